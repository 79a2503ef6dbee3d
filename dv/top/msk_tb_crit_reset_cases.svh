// Critical shutdown and external hot through reset

// Core whose sensor is held at the top code, which is critical even at the reset limit
localparam int unsigned CRIT_RESET_CORE = 3;
localparam logic [9:0] CRIT_RESET_CODE = 10'h3FF;

// Values written before each reset, none of them a reset value
localparam logic [31:0] CRIT_RESET_LIMIT = 32'h3F0;
localparam int unsigned CRIT_RESET_HOLD = 600;
localparam int unsigned CRIT_RESET_HOT_LEVEL = 3;
localparam int unsigned CRIT_RESET_SHIFT = 5;
localparam logic [31:0] CRIT_RESET_IRQS = 32'((1 << IRQ_CRITICAL) | (1 << IRQ_EXT_HOT));

// Reset length, and the cycles the hot input leads the reset
localparam int unsigned CRIT_RESET_CYCLES = 6;
localparam int unsigned CRIT_RESET_LEAD = 24;

// Cycles of modelled status kept for the reads
localparam int unsigned CRIT_RESET_HISTORY = 256;

// Model of crit_shutdown, external hot, their status bits and irq, from the thermal chapter, the
// reset rules and the register map
bit crit_watch = 1'b0;
bit crit_model_valid = 1'b0;
bit crit_model;
bit crit_model_set;
bit hot_sync_first;
bit hot_sync_second;
logic [15:0] hot_count;
bit hot_model;
bit hot_model_set;
logic [1:0] status_model;
logic [1:0] enable_model;
bit irq_model;
logic [9:0] crit_limit_model;
logic [15:0] hot_hold_model;
logic [1:0] status_history[CRIT_RESET_HISTORY];
bit rst_n_before = 1'b0;
int unsigned crit_model_errors = 0;
longint unsigned crit_checked_cycles = 0;
longint unsigned crit_checked_reset_cycles = 0;

// What the monitor saw in the last reset and after it
longint unsigned reset_cycles_seen;
longint unsigned reset_cycles_sampled;
longint unsigned reset_cycles_hot;
longint unsigned reset_cycles_crit_high;
longint unsigned first_hit_cycle;
longint unsigned crit_rise_cycle;

// Compare one port with the model
function automatic void check_crit_port(string name, logic seen, bit expected);
  if (seen === expected) return;
  crit_model_errors++;
  if (crit_model_errors <= 10) begin
    report_error($sformatf("cycle %0d: %s is %b, expected %b%s", cycle, name, seen, expected,
                           rst_n ? "" : " in reset"));
  end
endfunction

always @(posedge clk) begin
  bit hit;
  bit hot_active;
  bit write_done;
  logic [1:0] clear;
  if (crit_watch) begin
    // Compare the values of this cycle
    // A power-on reset shows crit_shutdown low from its first cycle on, and a reset of the block
    // alone shows the kept value. irq is low in every reset cycle of either kind.
    if (crit_model_valid) begin
      check_crit_port("crit_shutdown", crit_shutdown, crit_model && (rst_n || warm_rst));
      check_crit_port("irq", irq, irq_model && rst_n);
      crit_checked_cycles++;
      if (!rst_n) crit_checked_reset_cycles++;
    end

    // Find the critical samples of this cycle
    hit = 1'b0;
    for (int c = 0; c < core_count; c++) begin
      if (temp_valid[c] && temp_code[c*TEMP_W+:TEMP_W] >= crit_limit_model) hit = 1'b1;
    end

    // Count the reset cycles and the conditions in them
    if (!rst_n) begin
      if (rst_n_before) begin
        reset_cycles_seen = 0;
        reset_cycles_sampled = 0;
        reset_cycles_hot = 0;
        reset_cycles_crit_high = 0;
        first_hit_cycle = 0;
        crit_rise_cycle = 0;
      end
      reset_cycles_seen++;
      if (temp_valid[CRIT_RESET_CORE] &&
          temp_code[CRIT_RESET_CORE*TEMP_W+:TEMP_W] == CRIT_RESET_CODE) begin
        reset_cycles_sampled++;
      end
      if (ext_hot_async) reset_cycles_hot++;
      if (crit_shutdown) reset_cycles_crit_high++;
    end else begin
      if (hit && first_hit_cycle == 0) first_hit_cycle = cycle;
      if (crit_shutdown === 1'b1 && crit_rise_cycle == 0) crit_rise_cycle = cycle;
    end

    // Advance the model
    if (!rst_n) begin
      if (!warm_rst) crit_model = 1'b0;
      crit_model_set = 1'b0;
      hot_sync_first = 1'b0;
      hot_sync_second = 1'b0;
      hot_count = '0;
      hot_model = 1'b0;
      hot_model_set = 1'b0;
      status_model = {1'b0, crit_model && warm_rst};
      enable_model = '0;
      irq_model = 1'b0;
      crit_limit_model = 10'h3FF;
      hot_hold_model = '0;
      crit_model_valid = 1'b1;
    end else begin
      write_done = psel && penable && pready && pwrite && !pslverr;
      clear = (write_done && paddr == REG_IRQ_STATUS && pstrb[0]) ? pwdata[2:1] : 2'b00;
      hot_active = hot_sync_second || hot_count != 0;
      irq_model = (status_model & enable_model) != 2'b00;
      status_model = (status_model & ~clear) | {hot_model_set, crit_model_set};
      crit_model_set = hit && !crit_model;
      crit_model = crit_model || hit;
      hot_model_set = hot_active && !hot_model;
      hot_model = hot_active;
      if (hot_sync_second) hot_count = hot_hold_model;
      else if (hot_count != 0) hot_count--;
      hot_sync_second = hot_sync_first;
      hot_sync_first = ext_hot_async;
      if (write_done && paddr == REG_IRQ_ENABLE && pstrb[0]) enable_model = pwdata[2:1];
      if (write_done && paddr == REG_THERM_CRIT) begin
        if (pstrb[0]) crit_limit_model[7:0] = pwdata[7:0];
        if (pstrb[1]) crit_limit_model[9:8] = pwdata[9:8];
      end
      if (write_done && paddr == REG_THERM_HOT) begin
        if (pstrb[2]) hot_hold_model[7:0] = pwdata[23:16];
        if (pstrb[3]) hot_hold_model[15:8] = pwdata[31:24];
      end
    end
    status_history[(cycle+1)%CRIT_RESET_HISTORY] = status_model;
    rst_n_before = rst_n;
  end
end

// Reset value of a register the test writes, from the register map
function automatic logic [31:0] crit_reset_value(logic [15:0] addr);
  case (addr)
    REG_THERM_CRIT: return 32'h3FF;
    REG_THERM_FILTER: return 32'h2;
    default: return 32'h0;
  endcase
endfunction

// Hold or free the critical sensor, in force from the cycle in which this returns
task automatic hold_crit_sensor(bit on);
  @(negedge clk);
  #1;
  u_plant.held_code[CRIT_RESET_CORE] = CRIT_RESET_CODE;
  u_plant.held[CRIT_RESET_CORE] = on;
  @(negedge clk);
endtask

// One reset with the critical sample and the hot input present in every cycle of it
task automatic crit_reset_case(bit warm, bit latched, int unsigned first, string what);
  logic [15:0] order[5];
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  longint unsigned release_cycle;
  longint unsigned setup;
  logic [1:0] expected;
  $display("tb: cycle %0d case: %s", cycle, what);

  // Move the registers of the case away from their reset values
  u_apb.write(REG_IRQ_ENABLE, CRIT_RESET_IRQS);
  u_apb.write(REG_THERM_CRIT, CRIT_RESET_LIMIT);
  u_apb.write(REG_THERM_HOT, {16'(CRIT_RESET_HOLD), 12'h0, 4'(CRIT_RESET_HOT_LEVEL)});
  u_apb.write(REG_THERM_FILTER, CRIT_RESET_SHIFT);
  cfg_filt_shift = CRIT_RESET_SHIFT;
  if (crit_shutdown !== latched) begin
    report_error($sformatf("%s: crit_shutdown is %b before the case", what, crit_shutdown));
  end

  // Raise the hot input, and the critical sample if the shutdown is latched already
  @(negedge clk);
  ext_hot_async = 1'b1;
  if (latched) hold_crit_sensor(1'b1);
  wait_cycles(CRIT_RESET_LEAD);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_EXT_HOT), 32'(1 << IRQ_EXT_HOT),
                   "IRQ_STATUS.EXT_HOT before the reset");
  if (!irq) report_error($sformatf("%s: irq low before the reset with EXT_HOT enabled", what));

  // Reset, with the critical sample from the first cycle of the reset on
  if (!latched) hold_crit_sensor(1'b1);
  else @(negedge clk);
  $display("tb: cycle %0d reset for %0d cycles, crit_shutdown %b, warm_rst %b", cycle,
           CRIT_RESET_CYCLES, crit_shutdown, warm);
  if (warm) warm_reset(CRIT_RESET_CYCLES, what);
  else apply_reset(CRIT_RESET_CYCLES);
  release_cycle = cycle;

  // Follow the reset values in the testbench's copies
  cfg_filt_shift = 2;
  if (warm) begin
    after_warm_reset();
  end else begin
    ramp_reset_values();
    u_idle.init_done = 1'b0;
  end

  // Read the touched registers from the first cycle after the reset on, one first in each case
  order = '{REG_IRQ_STATUS, REG_THERM_CRIT, REG_IRQ_ENABLE, REG_THERM_HOT, REG_THERM_FILTER};
  addrs = new[6];
  for (int i = 0; i < 5; i++) addrs[i] = order[(first+i)%5];
  addrs[5] = REG_IRQ_STATUS;
  u_apb.read_burst(addrs, words, sampled);
  if (sampled.size() != 6 || sampled[0] != release_cycle + 1) begin
    report_error($sformatf("%s: the first read did not start in the first cycle after reset",
                           what));
  end
  for (int i = 0; i < int'(words.size()); i++) begin
    setup = sampled[i] - 1;
    if (addrs[i] == REG_IRQ_STATUS) begin
      // Require the other bits at their reset value in the first read only
      expected = status_history[setup%CRIT_RESET_HISTORY];
      if (words[i][2:1] != expected || (i == 0 && (words[i] & ~32'h6) != '0)) begin
        report_error($sformatf(
                     "%s: IRQ_STATUS set up %0d cycles after reset reads 0x%08h, expected CRITICAL %b and EXT_HOT %b",
                     what,
                     setup - release_cycle,
                     words[i],
                     expected[0],
                     expected[1]
                     ));
      end
    end else if (words[i] != crit_reset_value(addrs[i])) begin
      report_error($sformatf("%s: read of 0x%04h set up %0d cycles after reset is 0x%08h, expected 0x%08h",
                             what, addrs[i], setup - release_cycle, words[i],
                             crit_reset_value(addrs[i])));
    end
  end
  $display("tb: cycle %0d reads from cycle %0d: 0x%04h = 0x%08h first, IRQ_STATUS 0x%08h last",
           cycle, release_cycle, addrs[0], words[0], words[5]);
  if (words[5][2:1] != 2'b11) begin
    report_error($sformatf("%s: IRQ_STATUS 0x%08h after reset, expected CRITICAL and EXT_HOT",
                           what, words[5]));
  end

  // Check the reset cycles, and the rise after them unless the shutdown was kept
  $display(
      "tb: %0d reset cycles, critical sample in %0d, hot input in %0d, crit_shutdown high in %0d",
      reset_cycles_seen, reset_cycles_sampled, reset_cycles_hot, reset_cycles_crit_high);
  if (reset_cycles_seen != CRIT_RESET_CYCLES || reset_cycles_sampled != CRIT_RESET_CYCLES ||
      reset_cycles_hot != CRIT_RESET_CYCLES) begin
    report_error($sformatf("%s: the conditions were not present in every reset cycle", what));
  end
  if (first_hit_cycle != release_cycle) begin
    report_error($sformatf("%s: first critical sample after reset in cycle %0d, reset ended at %0d",
                           what, first_hit_cycle, release_cycle));
  end
  if (warm && latched) begin
    if (reset_cycles_crit_high != CRIT_RESET_CYCLES || crit_rise_cycle != release_cycle) begin
      report_error($sformatf(
                   "%s: crit_shutdown high in %0d of %0d reset cycles and from cycle %0d after, expected all and %0d",
                   what,
                   reset_cycles_crit_high,
                   CRIT_RESET_CYCLES,
                   crit_rise_cycle,
                   release_cycle
                   ));
    end else begin
      $display("tb: cycle %0d crit_shutdown kept high through the reset", cycle);
    end
  end else begin
    if (reset_cycles_crit_high != 0) begin
      report_error($sformatf("%s: crit_shutdown high in %0d reset cycles, expected none", what,
                             reset_cycles_crit_high));
    end
    if (crit_rise_cycle != release_cycle + 1) begin
      report_error($sformatf("%s: crit_shutdown rose in cycle %0d, expected %0d", what,
                             crit_rise_cycle, release_cycle + 1));
    end else begin
      $display("tb: cycle %0d crit_shutdown rose in cycle %0d, 1 cycle after the first sample",
               cycle, crit_rise_cycle);
    end
  end

  // Enable both interrupts, then clear both bits while the conditions stay
  u_apb.write(REG_IRQ_ENABLE, CRIT_RESET_IRQS);
  wait_cycles(3);
  if (!irq) report_error($sformatf("%s: irq low with CRITICAL and EXT_HOT enabled", what));
  u_apb.write(REG_IRQ_STATUS, CRIT_RESET_IRQS);
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, CRIT_RESET_IRQS,
                   "IRQ_STATUS cleared while both conditions stay");
  wait_cycles(3);
  if (irq) report_error($sformatf("%s: irq high after CRITICAL and EXT_HOT were cleared", what));

  // Drop both conditions and let the core's sensor report a normal temperature
  ext_hot_async = 1'b0;
  hold_crit_sensor(1'b0);
  wait_cycles(2 * SENSOR_PERIOD);
  if (!crit_shutdown) begin
    report_error($sformatf("%s: crit_shutdown fell without a power-on reset", what));
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, CRIT_RESET_IRQS,
                   "IRQ_STATUS after the conditions ended");
endtask

// Critical shutdown through a reset of the block alone and a power-on reset
task automatic test_crit_reset();
  crit_watch = 1'b1;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(2);
  crit_reset_case(1'b1, 1'b0, 1, "reset of the block alone, sample critical from its first cycle");
  crit_reset_case(1'b1, 1'b1, 0, "reset of the block alone, shutdown latched before it");
  bring_up(6.0 * NUM_CORES);
  wait_periods(2);
  crit_reset_case(1'b0, 1'b0, 2, "power-on reset, sample critical from its first cycle");
  crit_reset_case(1'b0, 1'b1, 3, "power-on reset, shutdown latched before it");
  $display("tb: crit_shutdown and irq compared in %0d cycles, %0d in reset, %0d differences",
           crit_checked_cycles, crit_checked_reset_cycles, crit_model_errors);
  if (crit_checked_reset_cycles < 4 * CRIT_RESET_CYCLES) begin
    report_error("the model was not compared in every reset cycle of the cases");
  end
  crit_watch = 1'b0;
endtask
