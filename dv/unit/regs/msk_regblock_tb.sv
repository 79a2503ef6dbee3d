// Register block testbench

module msk_regblock_tb
  import msk_pkg::*;
  import msk_regmap_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned NUM_EVENTS = 16,
    parameter string BUILD_NAME = "large"
);

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RANDOM_TRANSFERS = 20_000;
  localparam int unsigned FLAG_WRITABLE = 1;
  localparam int unsigned FLAG_SLOW = 2;
  localparam int unsigned FLAG_TABLE = 4;
  localparam int unsigned FLAG_TEL = 32;
  localparam logic [15:0] UNIT_CORE_BASE = 16'h4800;
  localparam logic [15:0] UNIT_RAIL_BASE = 16'h5100;
  localparam int unsigned IRQ_LOOP_REFUSED = 13;
  localparam int unsigned STATUS_OP_TABLE_OK = 2;
  localparam logic [3:0] CAP_OPEN = 4'hF;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] rw;
    logic [31:0] lock;
    logic [31:0] w1c;
    logic [31:0] wo;
    logic [31:0] flags;
  } entry_t;

  logic clk;
  logic rst_n;
  logic warm_rst;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) cfg ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp ();
  msk_budget_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) budget ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_railstate_if #(.NUM_RAILS(NUM_RAILS)) railstate ();
  msk_droop_if #(.NUM_CORES(NUM_CORES)) droop ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) droop_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) idle_cap ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle ();
  msk_rampstat_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) ramp ();
  msk_telread_if tel ();

  msk_regblock #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(NUM_EVENTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .status(status),
      .est(est),
      .temp(temp),
      .budget(budget),
      .target(target),
      .opstate(opstate),
      .rail(railstate),
      .droop(droop),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .idle(idle),
      .ramp(ramp),
      .tel(tel)
  );

  // Clock and watchdog
  int unsigned cycle_count;
  int unsigned error_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle_count);
      $finish;
    end
  end

  // Count fault-clear, apply and snapshot pulses
  int unsigned vreg_clear_count[NUM_RAILS];
  int unsigned clk_clear_count [NUM_CORES];
  int unsigned idle_clear_count[NUM_CORES];
  int unsigned apply_count;
  int unsigned snapshot_count;

  always @(posedge clk) begin
    for (int unsigned index = 0; index < NUM_RAILS; index++) begin
      if (cfg.vreg_fault_clr[index]) vreg_clear_count[index]++;
    end
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (cfg.clk_fault_clr[core]) clk_clear_count[core]++;
      if (cfg.idle_fault_clr[core]) idle_clear_count[core]++;
    end
    if (cfg.rm_apply) apply_count++;
    if (cfg.tel_snapshot) snapshot_count++;
  end

  // Telemetry unit stand-in: answers tel_latency cycles after start with a
  // value of the word and the number of snapshots taken, 0 before the first
  int unsigned tel_latency;
  int unsigned tel_snapshots;
  int unsigned tel_starts;
  int unsigned tel_countdown;
  logic [13:0] tel_word_q;

  function automatic logic [31:0] tel_value(input logic [13:0] word, input int unsigned snapshots);
    if (snapshots == 0) return 32'h0;
    return (32'(word) * 32'h9E37_79B1) ^ (32'(snapshots) * 32'h85EB_CA6B);
  endfunction

  always @(posedge clk) begin
    tel.valid <= 1'b0;
    tel.rdata <= 32'hDEAD_BEEF;
    if (!rst_n) begin
      tel_snapshots = 0;
      tel_countdown = 0;
    end else begin
      if (tel_countdown > 0) begin
        tel_countdown--;
        if (tel_countdown == 0) begin
          tel.valid <= 1'b1;
          tel.rdata <= tel_value(tel_word_q, tel_snapshots);
        end
      end
      if (tel.start) begin
        tel_starts++;
        if (tel_countdown != 0) fail("telemetry start while a read is under way");
        tel_word_q = tel.word;
        tel_countdown = tel_latency - 1;
        if (tel_latency == 1) begin
          tel.valid <= 1'b1;
          tel.rdata <= tel_value(tel.word, tel_snapshots);
        end
      end
      if (cfg.tel_snapshot) tel_snapshots++;
    end
  end

  function automatic void fail(input string message);
    error_count++;
    $display("ERROR (cycle %0d): %s", cycle_count, message);
  endfunction

  function automatic void check(input logic [31:0] seen, input logic [31:0] expected,
                                input string what);
    if (seen !== expected) begin
      fail($sformatf("%s: expected 0x%08x, seen 0x%08x", what, expected, seen));
    end
  endfunction

  // Expectation table from the register description
  entry_t entries[$];
  int entry_index[int];

  task automatic load_table();
    string build_dir;
    string path;
    logic [223:0] rows[0:4095];
    int unsigned count;
    if (!$value$plusargs("build_dir=%s", build_dir)) begin
      $display("TEST FAILED: +build_dir not given");
      $finish;
    end
    path = {build_dir, "/regs/regs_", BUILD_NAME, ".hex"};
    for (int row = 0; row < 4096; row++) rows[row] = 'x;
    $readmemh(path, rows);
    if ($isunknown(rows[0])) begin
      $display("TEST FAILED: cannot read %s", path);
      $finish;
    end
    count = rows[0][223:192];
    for (int unsigned row = 1; row <= count; row++) begin
      entry_t entry;
      {entry.addr, entry.reset, entry.rw, entry.lock, entry.w1c, entry.wo, entry.flags} = {
        rows[row][207:192],
        rows[row][191:160],
        rows[row][159:128],
        rows[row][127:96],
        rows[row][95:64],
        rows[row][63:32],
        rows[row][31:0]
      };
      entry_index[int'(entry.addr)] = entries.size();
      entries.push_back(entry);
    end
    $display("loaded %0d registers from %s", entries.size(), path);
  endtask

  // Register model
  logic [31:0] model_value[int];
  logic [31:0] model_bank[2][int];
  bit model_active;
  bit model_pending;
  bit model_started;
  bit model_loop_refused;
  bit model_clk_written[16];
  bit model_vmin_written[16];
  int unsigned model_windows;
  int unsigned model_periods;
  int unsigned model_applies;
  int unsigned model_snapshots;

  function automatic bit mapped(input logic [15:0] addr);
    return entry_index.exists(int'(addr));
  endfunction

  function automatic entry_t entry_of(input logic [15:0] addr);
    return entries[entry_index[int'(addr)]];
  endfunction

  function automatic void model_reset();
    model_value.delete();
    model_bank[0].delete();
    model_bank[1].delete();
    foreach (entries[index]) begin
      model_value[int'(entries[index].addr)]   = entries[index].reset;
      model_bank[0][int'(entries[index].addr)] = entries[index].reset;
      model_bank[1][int'(entries[index].addr)] = entries[index].reset;
    end
    model_active = 0;
    model_pending = 0;
    model_started = 0;
    model_loop_refused = 0;
    model_windows = 0;
    model_periods = 0;
    model_applies = 0;
    model_snapshots = 0;
    foreach (model_clk_written[level]) begin
      model_clk_written[level]  = 0;
      model_vmin_written[level] = 0;
    end
  endfunction

  // The table is valid once both fields of every level were written and it never falls
  function automatic bit model_table_ok();
    for (int level = 0; level < 16; level++) begin
      if (!model_clk_written[level] || !model_vmin_written[level]) return 0;
    end
    for (int level = 1; level < 16; level++) begin
      logic [31:0] low;
      logic [31:0] high;
      low  = model_value[int'(ADDR_OP_POINT)+4*(level-1)];
      high = model_value[int'(ADDR_OP_POINT)+4*level];
      if (high[7:0] < low[7:0] || high[15:8] < low[15:8]) return 0;
    end
    return 1;
  endfunction

  // A privileged, aligned write that sets LOOP_EN against an invalid table sets LOOP_REFUSED
  function automatic bit model_loop_refusal(input bit write, input logic [15:0] addr,
                                            input logic [31:0] data, input logic [3:0] strb,
                                            input logic [2:0] prot);
    return write && addr == ADDR_CTRL && prot[0] && strb[0] && data[0] && !model_table_ok();
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Expected error of a transfer, from the access rules of the map
  function automatic bit model_error(input bit write, input logic [15:0] addr,
                                     input logic [31:0] data, input logic [3:0] strb,
                                     input logic [2:0] prot);
    entry_t entry;
    logic [31:0] ctrl;
    if (addr[1:0] != 0 || !mapped(addr)) return 1;
    if (!write) return 0;
    entry = entry_of(addr);
    if ((entry.flags & FLAG_WRITABLE) == 0 || !prot[0]) return 1;
    if (entry.lock != 0 && model_started && addr != ADDR_CTRL) return 1;
    if (addr == ADDR_CTRL) begin
      ctrl = model_value[int'(ADDR_CTRL)];
      if (strb[0] && data[6:4] > 3'(POLICY_HYBRID)) return 1;
      if (strb[0] && data[0] && !model_table_ok()) return 1;
      if (model_started && strb[1] && data[11:8] != ctrl[11:8]) return 1;
    end
    return 0;
  endfunction

  // Observation words from the driven inputs, laid out as in the map
  function automatic logic [31:0] core_word(input int core, input int field);
    case (field)
      0: return 32'(est.power[core]);
      1: return 32'(est.current[core]);
      2: return 32'(est.activity[core]);
      3: return 32'(est.leakage[core]);
      4: return 32'(temp.temp[core]) | (32'(temp.trip[core]) << 16);
      5:
      return 32'(opstate.level[core]) | (32'(opstate.ceiling[core]) << 4) |
          (32'(opstate.committed[core]) << 8) | (32'(target.level[core]) << 12) |
          (32'(target.reason[core]) << 16) | (32'(est.level[core]) << 20) |
          (32'(est.gated[core]) << 24) | (32'(opstate.core_fault[core]) << 28);
      6: return 32'(target.budget[core]);
      default: return 32'(budget.thermal_budget[core]);
    endcase
  endfunction

  function automatic logic [31:0] rail_word(input int rail, input int field);
    case (field)
      0: return 32'(est.rail_power[rail]);
      1: return 32'(est.rail_current[rail]);
      2: return 32'(est.rail_vavg[rail]);
      3: return 32'(est.rail_scale[rail]);
      4: return 32'(opstate.vforce[rail]);
      5:
      return 32'(opstate.setpoint[rail]) | (32'(opstate.vfloor[rail]) << 8) |
          (32'(opstate.rail_fault[rail]) << 16);
      6: return 32'(budget.rail_budget[rail]);
      default: return 32'(est.rail_recip[rail]);
    endcase
  endfunction

  function automatic logic [31:0] unit_core_word(input int core, input int field);
    if (field == 0) begin
      return 32'(droop_cap.cap[core]) | (32'(droop.stretch[core]) << 4) |
          (32'(droop.throttle[core]) << 5) | (32'(droop.hold[core]) << 6) |
          (32'(droop.active[core]) << 7) | (32'(droop.escalations[core]) << 8);
    end
    return 32'(idle.state[core]) | (32'(idle.powered[core]) << 4) |
        (32'(idle.waking[core]) << 5) | (32'(status.idle_fault[core]) << 8) |
        (32'(ramp.hold[core]) << 12) | (32'(idle_cap.cap[core]) << 16);
  endfunction

  function automatic logic [31:0] unit_rail_word(input int index, input int field);
    case (field)
      0: return 32'(railstate.voltage[index]);
      1: return {{15{railstate.droop[index][16]}}, railstate.droop[index]};
      2: return {{15{railstate.margin[index][16]}}, railstate.margin[index]};
      3:
      return 32'(ramp.waiting[index]) | (32'(ramp.active[index]) << 8) |
          (32'(ramp.longest_wait[index]) << 16);
      default: return 32'(ramp.tokens[index]);
    endcase
  endfunction

  // Expected read value while every status input is idle
  function automatic logic [31:0] model_read(input logic [15:0] addr);
    entry_t entry;
    entry = entry_of(addr);
    if ((entry.flags & FLAG_TEL) != 0) return tel_value(addr[15:2], model_snapshots);
    if (addr >= 16'h4000 && addr < UNIT_CORE_BASE) begin
      return core_word(int'(addr[13:5]), int'(addr[4:2]));
    end
    if (addr >= UNIT_CORE_BASE && addr < 16'h5000) begin
      return unit_core_word(int'((addr - UNIT_CORE_BASE) >> 5), int'(addr[4:2]));
    end
    if (addr >= 16'h5000 && addr < UNIT_RAIL_BASE) begin
      return rail_word(int'(addr[11:5]), int'(addr[4:2]));
    end
    if (addr >= UNIT_RAIL_BASE && addr < 16'h6000) begin
      return unit_rail_word(int'((addr - UNIT_RAIL_BASE) >> 5), int'(addr[4:2]));
    end
    if ((entry.flags & FLAG_TABLE) != 0) return model_bank[!model_active][int'(addr)];
    case (addr)
      ADDR_TABLE_CTRL: return (32'(model_pending) << 8) | (32'(model_active) << 9);
      ADDR_IRQ_STATUS: return 32'(model_loop_refused) << IRQ_LOOP_REFUSED;
      ADDR_STATUS:
      return 32'(model_started) | (32'(opstate.init_done) << 1) | (32'(model_table_ok()) << 2);
      ADDR_WINDOW_COUNT: return model_windows;
      ADDR_PERIOD_COUNT: return model_periods;
      ADDR_PKG_POWER: return 32'(est.pkg_power);
      ADDR_PKG_GRANT: return 32'(budget.pkg_grant);
      ADDR_CAP_PKG_TRIM: return 32'(budget.pkg_trim);
      ADDR_RM_CTRL:
      return (model_value[int'(addr)] & entry.rw) | (32'(railstate.apply_pending) << 8);
      default: return model_value[int'(addr)] & ~entry.w1c & ~entry.wo;
    endcase
  endfunction

  // Apply a completed write to the model, on the edge given by close
  function automatic void model_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, input bit close);
    entry_t entry;
    logic [31:0] mask;
    bit swap_request;
    bit swap_now;
    int bank;
    entry = entry_of(addr);
    mask = strobe_mask(strb) & entry.rw;
    swap_request = (addr == ADDR_TABLE_CTRL) && strb[0] && data[0];
    swap_now = close && (model_pending || swap_request);
    if ((entry.flags & FLAG_TABLE) != 0) begin
      bank = swap_now ? int'(model_active) : int'(!model_active);
      model_bank[bank][int'(addr)] = (model_bank[bank][int'(addr)] & ~mask) | (data & mask);
    end else begin
      model_value[int'(addr)] = (model_value[int'(addr)] & ~mask) | (data & mask);
    end
    if (addr == ADDR_CTRL && model_value[int'(ADDR_CTRL)][0]) model_started = 1;
    if (addr >= ADDR_OP_POINT && addr < ADDR_OP_POINT + 16'h40) begin
      if (strb[0]) model_clk_written[int'(addr-ADDR_OP_POINT)/4] = 1;
      if (strb[1]) model_vmin_written[int'(addr-ADDR_OP_POINT)/4] = 1;
    end
    if (addr == ADDR_IRQ_STATUS && strb[1] && data[IRQ_LOOP_REFUSED]) model_loop_refused = 0;
    if (addr == ADDR_RM_CTRL && strb[0] && data[1]) model_applies++;
    if (addr == ADDR_TEL_CTRL && strb[0] && data[0]) model_snapshots++;
    if (swap_now) begin
      model_active  = !model_active;
      model_pending = 0;
    end else if (swap_request) begin
      model_pending = 1;
    end
  endfunction

  function automatic void model_edge(input bit close);
    if (close && model_pending) begin
      model_active  = !model_active;
      model_pending = 0;
    end
  endfunction

  // Hardware events placed in the cycle in which a transfer completes
  bit random_close;
  bit hook_close;
  int hook_trip;
  int hook_rail;
  int hook_overflow;
  int hook_droop;

  task automatic idle_cycle();
    bit close;
    close = random_close && ($urandom_range(0, 15) == 0);
    est.window_close = close;
    @(negedge clk);
    est.window_close = 1'b0;
    if (close) model_windows++;
    model_edge(close);
  endtask

  // One APB transfer, stepped at negedges and checked against the model
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                     output bit error, output int waits);
    bit close;
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = strb;
    pprot = prot;
    idle_cycle();
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      idle_cycle();
      waits++;
      if (waits > 8) begin
        fail($sformatf("no PREADY for 0x%04x", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;

    // Completion cycle
    close = hook_close || (random_close && ($urandom_range(0, 15) == 0));
    est.window_close = close;
    if (hook_trip >= 0) status.trip_set[hook_trip] = 1'b1;
    if (hook_rail >= 0) budget.rail_floored[hook_rail] = 1'b1;
    if (hook_overflow >= 0) status.rm_overflow_set[hook_overflow] = 1'b1;
    if (hook_droop >= 0) status.droop_set[hook_droop] = 1'b1;
    if (write && !error) begin
      model_write(addr, data, strb, close);
    end else begin
      model_edge(close);
    end
    if (close) model_windows++;
    @(negedge clk);
    est.window_close = 1'b0;
    if (hook_trip >= 0) status.trip_set[hook_trip] = 1'b0;
    if (hook_rail >= 0) budget.rail_floored[hook_rail] = 1'b0;
    if (hook_overflow >= 0) status.rm_overflow_set[hook_overflow] = 1'b0;
    if (hook_droop >= 0) status.droop_set[hook_droop] = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 0, input logic [3:0] strb = 4'hF,
                           input logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    bit error;
    int waits;
    bit predicted;
    bit refusal;
    predicted = model_error(1, addr, data, strb, prot);
    refusal   = model_loop_refusal(1, addr, data, strb, prot);
    if (predicted != expect_error) begin
      fail($sformatf("model and test disagree on the error of a write to 0x%04x", addr));
    end
    apb(1, addr, data, strb, prot, rdata, error, waits);
    if (refusal) model_loop_refused = 1;
    if (error != expect_error) begin
      fail($sformatf(
           "write 0x%04x = 0x%08x strb %b prot %b: PSLVERR %0d, expected %0d",
           addr,
           data,
           strb,
           prot,
           error,
           expect_error
           ));
    end
    if (waits != 0) fail($sformatf("write 0x%04x took %0d wait states", addr, waits));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 0);
    bit error;
    int waits;
    int expected_waits;
    expected_waits = 0;
    if (!expect_error && ((entry_of(addr).flags & FLAG_SLOW) != 0)) expected_waits = 2;
    if (!expect_error && ((entry_of(addr).flags & FLAG_TEL) != 0)) begin
      expected_waits = tel_latency + 1;
    end
    apb(0, addr, 32'h0, 4'h0, 3'b000, rdata, error, waits);
    if (error != expect_error) begin
      fail($sformatf("read 0x%04x: PSLVERR %0d, expected %0d", addr, error, expect_error));
    end
    if (waits != expected_waits) begin
      fail($sformatf("read 0x%04x took %0d wait states, expected %0d", addr, waits, expected_waits
           ));
    end
  endtask

  task automatic read_check(input logic [15:0] addr, input string what);
    logic [31:0] expected;
    logic [31:0] rdata;
    expected = model_read(addr);
    read_reg(addr, rdata);
    check(rdata, expected, $sformatf("%s read 0x%04x", what, addr));
  endtask

  // Idle inputs
  task automatic clear_inputs();
    est.window_close = 1'b0;
    est.window_done = 1'b0;
    est.activity = '0;
    est.leakage = '0;
    est.power = '0;
    est.current = '0;
    est.level = '0;
    est.gated = '0;
    est.rail_power = '0;
    est.rail_current = '0;
    est.rail_vavg = '0;
    est.rail_scale = '0;
    est.rail_recip = '0;
    est.pkg_power = '0;
    status.trip_set = '0;
    status.critical_set = 1'b0;
    status.ext_hot_set = 1'b0;
    status.vreg_timeout = '0;
    status.vreg_stray = '0;
    status.clk_timeout = '0;
    status.clk_stray = '0;
    status.period_tick = 1'b0;
    status.targets_valid = 1'b0;
    temp.temp = '0;
    temp.trip = '0;
    temp.ext_hot = 1'b0;
    temp.critical = 1'b0;
    budget.valid = 1'b0;
    budget.pkg_grant = '0;
    budget.rail_budget = '0;
    budget.thermal_budget = '0;
    budget.pkg_floored = 1'b0;
    budget.rail_floored = '0;
    budget.thermal_floored = '0;
    budget.pkg_saturated = 1'b0;
    budget.rail_saturated = '0;
    budget.thermal_saturated = '0;
    budget.pred_valid = 1'b0;
    budget.pkg_pred_delta = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) budget.rail_pred_delta[rail] = '0;
    budget.pkg_used_delta = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) budget.rail_used_delta[rail] = '0;
    budget.pkg_trim = '0;
    target.valid = 1'b0;
    target.level = '0;
    target.budget = '0;
    for (int core = 0; core < NUM_CORES; core++) target.reason[core] = LIMIT_NONE;
    opstate.level = '0;
    opstate.ceiling = '0;
    opstate.committed = '0;
    opstate.core_fault = '0;
    opstate.setpoint = '0;
    opstate.vfloor = '0;
    opstate.vforce = '0;
    opstate.rail_fault = '0;
    opstate.init_done = 1'b0;
    status.rm_overflow_set = '0;
    status.droop_set = '0;
    status.idle_fault = '0;
    railstate.valid = '0;
    railstate.voltage = '0;
    railstate.droop = '0;
    railstate.margin = '0;
    railstate.apply_pending = 1'b0;
    droop.stretch = '0;
    droop.throttle = '0;
    droop.hold = '0;
    droop.active = '0;
    droop.escalations = '0;
    for (int core = 0; core < NUM_CORES; core++) droop_cap.cap[core] = CAP_OPEN;
    idle_cap.cap = '0;
    for (int core = 0; core < NUM_CORES; core++) idle.state[core] = IDLE_ACTIVE;
    idle.powered = '0;
    idle.waking = '0;
    ramp.hold = '0;
    ramp.waiting = '0;
    ramp.longest_wait = '0;
    ramp.active = '0;
    ramp.tokens = '0;
  endtask

  task automatic reset_dut(input int cycles);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("PREADY high during reset");
      if (irq !== 1'b0) fail("irq high during reset");
    end
    rst_n = 1'b1;
    model_reset();
    apply_count = 0;
    snapshot_count = 0;
  endtask

  function automatic void check_pulse_counts(input string when);
    check(apply_count, model_applies, $sformatf("cfg.rm_apply pulses %s", when));
    check(snapshot_count, model_snapshots, $sformatf("cfg.tel_snapshot pulses %s", when));
  endfunction

  // Reset values and wait states of every register
  task automatic test_reset_values();
    $display("test: reset values of %0d registers", entries.size());
    foreach (entries[index]) begin
      logic [31:0] rdata;
      read_reg(entries[index].addr, rdata);
      check(rdata, entries[index].reset, $sformatf("reset value of 0x%04x", entries[index].addr));
    end
  endtask

  // Every unmapped or unaligned address ends in PSLVERR
  task automatic test_unmapped();
    int unsigned count;
    logic [31:0] rdata;
    count = 0;
    $display("test: unmapped word addresses");
    for (int unsigned addr = 0; addr < 32'h10000; addr += 4) begin
      if (!mapped(16'(addr))) begin
        read_reg(16'(addr), rdata, 1);
        if (addr % 64 == 0) write_reg(16'(addr), 32'hFFFF_FFFF, 1);
        count++;
      end
    end
    $display("  %0d unmapped words refused", count);
    $display("test: unaligned addresses");
    for (int unsigned offset = 1; offset < 4; offset++) begin
      read_reg(16'(ADDR_CTRL + offset), rdata, 1);
      write_reg(16'(ADDR_THERM_FILTER + offset), 32'h5, 1);
      read_check(ADDR_THERM_FILTER, "unaligned write left");
    end
  endtask

  // Access type and strobes of every register
  task automatic test_access_types();
    $display("test: access types and byte strobes");
    foreach (entries[index]) begin
      entry_t entry;
      logic [31:0] pattern;
      logic [3:0] strb;
      entry = entries[index];
      if (entry.addr == ADDR_CTRL || entry.addr == ADDR_TABLE_CTRL) continue;
      if ((entry.flags & FLAG_WRITABLE) == 0) begin
        write_reg(entry.addr, 32'hFFFF_FFFF, 1);
        read_check(entry.addr, "read-only after write");
        continue;
      end
      for (int round = 0; round < 4; round++) begin
        pattern = $urandom();
        strb = (round == 0) ? 4'hF : 4'($urandom());
        write_reg(entry.addr, pattern, 0, strb);
        read_check(entry.addr, "after strobed write");
      end
      write_reg(entry.addr, ~model_read(entry.addr), 1, 4'hF, 3'b000);
      read_check(entry.addr, "after unprivileged write");
      write_reg(entry.addr, entry.reset, 0);
      read_check(entry.addr, "after restore");
    end
  endtask

  // Configuration outputs follow the registers
  task automatic test_cfg_outputs();
    $display("test: configuration outputs");
    write_reg(ADDR_CAP_PKG_LIMIT, 32'h1234_5678);
    check(32'(cfg.pkg_limit), 32'h1234_5678, "cfg.pkg_limit");
    write_reg(ADDR_CAP_THERM_GAIN, 32'hABCD_0123);
    check(32'(cfg.kp_therm), 32'h0123, "cfg.kp_therm");
    check(32'(cfg.ki_therm), 32'hABCD, "cfg.ki_therm");
    write_reg(ADDR_THERM_TRIP, 32'h000A_0155);
    check(32'(cfg.trip_limit), 32'h155, "cfg.trip_limit");
    check(32'(cfg.trip_level), 32'hA, "cfg.trip_level");
    write_reg(ADDR_THERM_HOT, 32'h0777_0003);
    check(32'(cfg.hot_hold), 32'h0777, "cfg.hot_hold");
    check(32'(cfg.hot_level), 32'h3, "cfg.hot_level");
    write_reg(16'(ADDR_CAP_RAIL_LIMIT + 4 * (NUM_RAILS - 1)), 32'h0123_4567);
    check(32'(cfg.rail_limit[NUM_RAILS-1]), 32'h0123_4567, "cfg.rail_limit");
    write_reg(16'(ADDR_SEQ_SW_LIMIT + 4), 32'h9A31_C2D5);
    check(32'(cfg.sw_floor[4]), 32'h5, "cfg.sw_floor[4]");
    check(32'(cfg.sw_ceiling[4]), 32'hD, "cfg.sw_ceiling[4]");
    check(32'(cfg.sw_floor[7]), 32'hA, "cfg.sw_floor[7]");
    check(32'(cfg.sw_ceiling[7]), 32'h9, "cfg.sw_ceiling[7]");
    check(32'(cfg.sw_ceiling[0]), 32'hF, "cfg.sw_ceiling[0] at reset");
    write_reg(16'(ADDR_OP_POINT + 4 * 15), 32'h0000_C8F0);
    check(32'(cfg.op_clk_code[15]), 32'hF0, "cfg.op_clk_code[15]");
    check(32'(cfg.op_vmin[15]), 32'hC8, "cfg.op_vmin[15]");
  endtask

  // Loop enable, policy and the op-point lock
  task automatic test_lock();
    logic [31:0] rdata;
    $display("test: loop enable, policy and lock");
    for (int level = 0; level < 16; level++) begin
      write_reg(16'(ADDR_OP_POINT + 4 * level), 32'(level * 16 + ((level * 3) << 8)));
    end
    write_reg(16'(ADDR_OP_POINT + 4 * 7), 32'h0000_0505);
    read_check(ADDR_STATUS, "non-monotonic table");
    write_reg(ADDR_CTRL, 32'h0000_0301, 1);
    if (cfg.loop_en || cfg.loop_started) fail("loop enabled with a non-monotonic table");
    read_check(ADDR_IRQ_STATUS, "LOOP_REFUSED after a refused enable");
    write_reg(ADDR_IRQ_STATUS, 32'(1) << IRQ_LOOP_REFUSED);
    write_reg(16'(ADDR_OP_POINT + 4 * 7), 32'(7 * 16 + (21 << 8)));
    read_check(ADDR_STATUS, "monotonic table");
    write_reg(ADDR_CTRL, 32'h0000_0361, 1);
    write_reg(ADDR_CTRL, 32'h0000_0070, 1);
    read_check(ADDR_CTRL, "CTRL after refused policy");
    write_reg(ADDR_CTRL, 32'h0000_0500, 0, 4'b0010);
    check(32'(cfg.init_level), 32'h5, "cfg.init_level before start");
    write_reg(ADDR_CTRL, 32'h0000_0301);
    if (!cfg.loop_en || !cfg.loop_started) fail("loop not enabled");
    check(32'(cfg.init_level), 32'h3, "cfg.init_level set with the enable");
    read_check(ADDR_STATUS, "started");
    write_reg(16'(ADDR_OP_POINT + 4 * 3), 32'h0000_3030, 1);
    read_check(16'(ADDR_OP_POINT + 4 * 3), "locked op point");
    write_reg(ADDR_CTRL, 32'h0000_0401, 1);
    write_reg(ADDR_CTRL, 32'h0000_0400, 1, 4'b0010);
    write_reg(ADDR_CTRL, 32'h0000_0300);
    if (cfg.loop_en || !cfg.loop_started) fail("loop disable changed loop_started");
    write_reg(ADDR_CTRL, 32'h0000_0001, 0, 4'b0001);
    read_check(ADDR_CTRL, "CTRL after lane-0 enable");
    read_reg(ADDR_STATUS, rdata);
    if (rdata[0] !== 1'b1) fail("LOOP_STARTED cleared");
    read_check(ADDR_IRQ_STATUS, "LOOP_REFUSED after the lock");
  endtask

  // Write one op-point level with the given strobes
  task automatic write_level(input int level, input logic [7:0] clk_code, input logic [7:0] vmin,
                             input logic [3:0] strb = 4'hF);
    write_reg(16'(ADDR_OP_POINT + 4 * level), {16'h0, vmin, clk_code}, 0, strb);
  endtask

  // Try to enable the loop against an invalid table and check the refusal
  task automatic expect_refused_enable(input string what);
    logic [31:0] rdata;
    write_reg(ADDR_IRQ_STATUS, 32'(1) << IRQ_LOOP_REFUSED);
    read_reg(ADDR_STATUS, rdata);
    if (rdata[STATUS_OP_TABLE_OK] !== 1'b0) fail($sformatf("%s: OP_TABLE_OK is 1", what));
    write_reg(ADDR_CTRL, 32'h0000_0001, 1);
    if (cfg.loop_en !== 1'b0 || cfg.loop_started !== 1'b0) begin
      fail($sformatf("%s: loop turned on", what));
    end
    read_reg(ADDR_IRQ_STATUS, rdata);
    if (rdata[IRQ_LOOP_REFUSED] !== 1'b1) fail($sformatf("%s: LOOP_REFUSED not set", what));
    @(negedge clk);
    if (irq !== 1'b1) fail($sformatf("%s: irq low with LOOP_REFUSED enabled", what));
    read_check(ADDR_CTRL, $sformatf("%s: CTRL", what));
  endtask

  // One step of the table test: an optional write, then a refused enable or a valid table
  typedef enum int {
    STEP_WRITE,
    STEP_REFUSED,
    STEP_VALID
  } step_check_e;

  typedef struct {
    int level;
    logic [7:0] clk_code;
    logic [7:0] vmin;
    logic [3:0] strb;
    step_check_e check;
    string what;
  } table_step_t;

  table_step_t table_steps[$];

  function automatic void add_step(input int level, input int clk_code, input int vmin,
                                   input logic [3:0] strb, input step_check_e check,
                                   input string what = "");
    table_step_t step;
    step.level = level;
    step.clk_code = 8'(clk_code);
    step.vmin = 8'(vmin);
    step.strb = strb;
    step.check = check;
    step.what = what;
    table_steps.push_back(step);
  endfunction

  // Codes of the good table, rising with the level
  function automatic int good_clk(input int level);
    return 8'h21 + 3 * level;
  endfunction

  function automatic int good_vmin(input int level);
    return 100 + 8 * level;
  endfunction

  // The op-point table resets invalid and the loop stays off until it is complete and rising
  task automatic test_loop_refusal();
    logic [31:0] rdata;
    $display("test: loop enable against the op-point table");
    table_steps.delete();
    add_step(-1, 0, 0, 4'h0, STEP_REFUSED, "table not written");
    for (int level = 0; level < 16; level++) begin
      if (level != 9) add_step(level, good_clk(level), good_vmin(level), 4'hF, STEP_WRITE);
    end
    add_step(-1, 0, 0, 4'h0, STEP_REFUSED, "level 9 not written");
    add_step(9, good_clk(9), 0, 4'b0001, STEP_REFUSED, "level 9 without its voltage code");
    add_step(9, 0, good_vmin(9), 4'b0010, STEP_VALID, "complete rising table");

    // Falling frequency codes at a middle, the last and the first level
    add_step(5, good_clk(4) - 1, good_vmin(5), 4'hF, STEP_REFUSED, "level 5 frequency below 4");
    add_step(5, good_clk(5), good_vmin(5), 4'hF, STEP_VALID, "level 5 restored");
    add_step(15, good_clk(14) - 1, good_vmin(15), 4'hF, STEP_REFUSED,
             "level 15 frequency below 14");
    add_step(15, good_clk(15), good_vmin(15), 4'hF, STEP_VALID, "level 15 restored");
    add_step(0, good_clk(1) + 1, good_vmin(0), 4'hF, STEP_REFUSED, "level 0 frequency above 1");
    add_step(0, good_clk(0), good_vmin(0), 4'hF, STEP_VALID, "level 0 restored");

    // Falling voltage codes, written through byte lane 1 alone
    add_step(12, 0, good_vmin(11) - 1, 4'b0010, STEP_REFUSED, "level 12 voltage below 11");
    add_step(11, 0, good_vmin(11) - 1, 4'b0010, STEP_VALID, "level 11 equal to 12");
    add_step(11, 0, good_vmin(11), 4'b0010, STEP_REFUSED, "level 11 voltage above 12");
    add_step(12, 0, good_vmin(12), 4'b0010, STEP_VALID, "level 12 restored");
    add_step(1, good_clk(1), good_vmin(0) - 1, 4'hF, STEP_REFUSED, "level 1 voltage below 0");
    add_step(1, good_clk(1), good_vmin(1), 4'hF, STEP_VALID, "level 1 restored");

    write_reg(ADDR_IRQ_ENABLE, 32'(1) << IRQ_LOOP_REFUSED);
    read_reg(ADDR_STATUS, rdata);
    check(rdata, 32'h0, "STATUS after reset");
    foreach (table_steps[index]) begin
      table_step_t step;
      step = table_steps[index];
      if (step.check == STEP_REFUSED) $display("test: enable with %s", step.what);
      if (step.level >= 0) begin
        write_reg(16'(ADDR_OP_POINT + 4 * step.level), {16'h0, step.vmin, step.clk_code}, 0,
                  step.strb);
      end
      if (step.check == STEP_REFUSED) begin
        expect_refused_enable(step.what);
      end else if (step.check == STEP_VALID) begin
        read_reg(ADDR_STATUS, rdata);
        check(rdata, 32'h4, $sformatf("STATUS with %s", step.what));
      end
    end

    $display("test: enable with a complete rising table");
    write_reg(ADDR_IRQ_STATUS, 32'(1) << IRQ_LOOP_REFUSED);
    write_reg(ADDR_CTRL, 32'h0000_0001);
    if (cfg.loop_en !== 1'b1 || cfg.loop_started !== 1'b1) fail("loop not enabled");
    read_reg(ADDR_STATUS, rdata);
    check(rdata, 32'h5, "STATUS after the enable");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS after an accepted enable");
    write_reg(16'(ADDR_OP_POINT + 4 * 3), 32'h0, 1);
    read_check(16'(ADDR_OP_POINT + 4 * 3), "locked op point");
    write_reg(ADDR_CTRL, 32'h0000_0000);
    write_reg(ADDR_CTRL, 32'h0000_0001);
    if (cfg.loop_en !== 1'b1) fail("loop not enabled again after the lock");
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    reset_dut(4);
  endtask

  // Random op-point writes, with the table check and the enable refusal against the model
  task automatic test_table_check_random();
    int unsigned valid_seen;
    int unsigned refused;
    valid_seen = 0;
    refused = 0;
    $display("test: random op-point writes against the table check");
    for (int step = 0; step < 600; step++) begin
      int level;
      logic [3:0] strb;
      logic [31:0] rdata;
      level = $urandom_range(15, 0);
      strb  = ($urandom_range(3, 0) == 0) ? 4'($urandom()) : 4'hF;
      write_level(level, 8'(8'h20 + 3 * level + $urandom_range(4, 0) - 2),
                  8'(100 + 8 * level + $urandom_range(10, 0) - 5), strb);
      read_check(ADDR_STATUS, $sformatf("STATUS at step %0d", step));
      if (model_table_ok()) valid_seen++;
      if (step % 50 == 49 && !model_table_ok()) begin
        write_reg(ADDR_CTRL, 32'h0000_0001, 1);
        if (cfg.loop_en) fail($sformatf("loop on with an invalid table at step %0d", step));
        refused++;
      end
    end
    read_check(ADDR_IRQ_STATUS, "IRQ_STATUS after random table writes");
    $display("test: %0d steps with a valid table, %0d enables refused", valid_seen, refused);
    if (valid_seen < 20 || refused < 3) fail("random table writes cover too few cases");
    reset_dut(4);
  endtask

  // The droop cap reads 15 after a power-on reset, as every droop cap is then open
  task automatic test_droop_cap_reset();
    logic [31:0] rdata;
    $display("test: CORE_DROOP.CAP after reset");
    foreach (entries[index]) begin
      logic [15:0] addr;
      addr = entries[index].addr;
      if (addr >= ADDR_CORE_DROOP && addr < ADDR_CORE_DROOP + 16'(32 * NUM_CORES) &&
          addr[4:0] == 5'h0) begin
        read_reg(addr, rdata);
        check(rdata, 32'h0000_000F, $sformatf("CORE_DROOP at 0x%04x after reset", addr));
      end
    end
  endtask

  // Double-buffered tables against the window close
  task automatic pulse_close();
    est.window_close = 1'b1;
    @(negedge clk);
    est.window_close = 1'b0;
    model_windows++;
    model_edge(1);
  endtask

  task automatic test_swap();
    logic [15:0] coef0;
    logic [15:0] coef1;
    coef0 = ADDR_EST_COEF;
    coef1 = 16'(ADDR_EST_COEF + 4);
    $display("test: table swap at the window close");
    write_reg(coef0, 32'h0000_1111);
    check(32'(cfg.coef[0]), 32'h0, "active coef before swap");
    write_reg(ADDR_TABLE_CTRL, 32'h1);
    read_check(ADDR_TABLE_CTRL, "pending");
    repeat (3) idle_cycle();
    check(32'(cfg.coef[0]), 32'h0, "active coef while pending");
    pulse_close();
    read_check(ADDR_TABLE_CTRL, "after close");
    check(32'(cfg.coef[0]), 32'h1111, "active coef after swap");
    read_check(coef0, "shadow after swap");
    pulse_close();
    read_check(ADDR_TABLE_CTRL, "close without request");

    $display("test: swap written in the closing cycle");
    hook_close = 1;
    write_reg(ADDR_TABLE_CTRL, 32'h1);
    hook_close = 0;
    read_check(ADDR_TABLE_CTRL, "swap in closing cycle");
    check(32'(cfg.coef[0]), 32'h0, "active coef after closing-cycle swap");

    $display("test: shadow write on the swap edge");
    write_reg(coef1, 32'h0000_2222);
    write_reg(ADDR_TABLE_CTRL, 32'h1);
    hook_close = 1;
    write_reg(coef1, 32'h0000_3333);
    hook_close = 0;
    check(32'(cfg.coef[1]), 32'h2222, "active coef after swap edge");
    read_check(coef1, "shadow written on swap edge");
    write_reg(ADDR_TABLE_CTRL, 32'h1);
    pulse_close();
    check(32'(cfg.coef[1]), 32'h3333, "write on swap edge reaches the next bank");
    write_reg(16'(ADDR_EST_FREQ + 4 * 2), 32'hAAAA_5555);
    write_reg(16'(ADDR_EST_LEAK + 4 * 80), 32'h0000_7777);
    write_reg(ADDR_EST_RET_FRAC, 32'h0000_0042);
    write_reg(ADDR_TABLE_CTRL, 32'h1);
    pulse_close();
    check(32'(cfg.level_freq[2]), 32'h5555, "cfg.level_freq");
    check(32'(cfg.leak_grid[80]), 32'h7777, "cfg.leak_grid");
    check(32'(cfg.ret_frac), 32'h42, "cfg.ret_frac");
  endtask

  // Compare every active table word on cfg with the model's active bank
  function automatic int unsigned active_table_mismatches(input string what);
    int unsigned wrong;
    logic [31:0] expected;
    wrong = 0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      expected = model_bank[model_active][int'(ADDR_EST_COEF)+4*e];
      if (32'(cfg.coef[e]) !== expected) begin
        wrong++;
        if (wrong <= 4) fail($sformatf("%s: cfg.coef[%0d] 0x%04x, active bank 0x%04x", what, e,
                                       cfg.coef[e], expected));
      end
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      expected = model_bank[model_active][int'(ADDR_EST_FREQ)+4*l];
      if (32'(cfg.level_freq[l]) !== expected) begin
        wrong++;
        if (wrong <= 4) fail($sformatf("%s: cfg.level_freq[%0d] 0x%04x, active bank 0x%04x", what,
                                       l, cfg.level_freq[l], expected));
      end
    end
    for (int i = 0; i < LEAK_ENTRIES; i++) begin
      expected = model_bank[model_active][int'(ADDR_EST_LEAK)+4*i];
      if (32'(cfg.leak_grid[i]) !== expected) begin
        wrong++;
        if (wrong <= 4) fail($sformatf("%s: cfg.leak_grid[%0d] 0x%04x, active bank 0x%04x", what,
                                       i, cfg.leak_grid[i], expected));
      end
    end
    expected = model_bank[model_active][int'(ADDR_EST_RET_FRAC)];
    if (32'(cfg.ret_frac) !== expected) begin
      wrong++;
      fail($sformatf("%s: cfg.ret_frac 0x%02x, active bank 0x%02x", what, cfg.ret_frac, expected));
    end
    return wrong;
  endfunction

  // Every table memory behind the swap: random shadow writes, swap requests and closes, some
  // of them in the completing cycle of a write, with the active words compared after every step
  task automatic test_table_banks();
    logic [15:0] addr;
    int unsigned writes;
    int unsigned requests;
    int unsigned swaps;
    int unsigned wrong;
    bit active_before;
    writes = 0;
    requests = 0;
    swaps = 0;
    wrong = 0;
    $display("test: every estimation table against the active bank");
    wrong += active_table_mismatches("after reset");
    for (int step = 0; step < 3000; step++) begin
      active_before = model_active;
      case ($urandom_range(9, 0))
        0, 1, 2, 3, 4: begin
          case ($urandom_range(3, 0))
            0: addr = 16'(ADDR_EST_COEF + 4 * $urandom_range(NUM_EVENTS - 1, 0));
            1: addr = 16'(ADDR_EST_FREQ + 4 * $urandom_range(NUM_LEVELS - 1, 0));
            2: addr = 16'(ADDR_EST_LEAK + 4 * $urandom_range(LEAK_ENTRIES - 1, 0));
            default: addr = ADDR_EST_RET_FRAC;
          endcase
          hook_close = ($urandom_range(7, 0) == 0);
          write_reg(addr, $urandom());
          hook_close = 0;
          writes++;
        end
        5, 6: begin
          hook_close = ($urandom_range(3, 0) == 0);
          write_reg(ADDR_TABLE_CTRL, 32'h1);
          hook_close = 0;
          requests++;
        end
        7: pulse_close();
        default: idle_cycle();
      endcase
      if (model_active != active_before) swaps++;
      wrong += active_table_mismatches($sformatf("step %0d", step));
      if (step % 500 == 499) read_check(ADDR_TABLE_CTRL, $sformatf("TABLE_CTRL at step %0d", step));
    end
    $display("test: %0d table writes, %0d swap requests, %0d swaps, %0d active words unequal",
             writes, requests, swaps, wrong);
    if (swaps < 50) fail($sformatf("only %0d swaps in the table test", swaps));
  endtask

  // Sticky status, W1C and interrupts
  task automatic test_status();
    logic [31:0] rdata;
    int core;
    int rail;
    core = NUM_CORES - 3;
    rail = NUM_RAILS - 1;
    $display("test: sticky status and W1C");
    write_reg(ADDR_IRQ_ENABLE, 32'h0000_0001);
    status.trip_set[core] = 1'b1;
    @(negedge clk);
    status.trip_set[core] = 1'b0;
    read_reg(16'(ADDR_TRIP + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "TRIP word after set");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h1, "IRQ_STATUS.TRIP");
    if (irq !== 1'b1) fail("irq low with TRIP enabled");

    $display("test: W1C against a set in the same cycle");
    hook_trip = core;
    write_reg(16'(ADDR_TRIP + 4 * (core / 32)), 32'h1 << (core % 32));
    hook_trip = -1;
    read_reg(16'(ADDR_TRIP + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "TRIP kept by the same-cycle set");
    write_reg(16'(ADDR_TRIP + 4 * (core / 32)), 32'h1 << (core % 32), 0, 4'h0);
    read_reg(16'(ADDR_TRIP + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "TRIP kept by a strobe-less clear");
    write_reg(16'(ADDR_TRIP + 4 * (core / 32)), 32'h1 << (core % 32));
    read_reg(16'(ADDR_TRIP + 4 * (core / 32)), rdata);
    check(rdata, 32'h0, "TRIP cleared");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high after clear");

    budget.rail_floored[rail] = 1'b1;
    @(negedge clk);
    write_reg(ADDR_RAIL_FLOORED, 32'hFF);
    read_reg(ADDR_RAIL_FLOORED, rdata);
    check(rdata, 32'h1 << rail, "RAIL_FLOORED held by its level");
    budget.rail_floored[rail] = 1'b0;
    write_reg(ADDR_RAIL_FLOORED, 32'hFF);
    read_reg(ADDR_RAIL_FLOORED, rdata);
    check(rdata, 32'h0, "RAIL_FLOORED cleared");
    hook_rail = rail;
    write_reg(ADDR_RAIL_FLOORED, 32'hFF);
    hook_rail = -1;
    read_reg(ADDR_RAIL_FLOORED, rdata);
    check(rdata, 32'h1 << rail, "RAIL_FLOORED set on the clear edge");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h10, "IRQ_STATUS.RAIL_FLOORED");
    write_reg(ADDR_RAIL_FLOORED, 32'hFF);

    status.critical_set = 1'b1;
    status.ext_hot_set = 1'b1;
    budget.pkg_floored = 1'b1;
    budget.thermal_floored[core] = 1'b1;
    @(negedge clk);
    status.critical_set = 1'b0;
    status.ext_hot_set = 1'b0;
    budget.pkg_floored = 1'b0;
    budget.thermal_floored[core] = 1'b0;
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h2E, "IRQ_STATUS after critical, hot and floored");
    write_reg(ADDR_IRQ_ENABLE, 32'h0000_0004);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with EXT_HOT enabled");
    write_reg(ADDR_IRQ_STATUS, 32'h0000_000E);
    write_reg(16'(ADDR_THERM_FLOORED + 4 * (core / 32)), 32'hFFFF_FFFF);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS cleared");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high after clearing EXT_HOT");

    $display("test: fault bits and their clear pulses");
    status.vreg_timeout[rail] = 1'b1;
    status.clk_stray[core] = 1'b1;
    read_reg(ADDR_VREG_FAULT, rdata);
    check(rdata, 32'h1 << rail, "VREG_FAULT.TIMEOUT");
    read_reg(16'(ADDR_CLK_STRAY + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "CLK_STRAY");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h240, "IRQ_STATUS fault summaries");
    for (int index = 0; index < NUM_RAILS; index++) vreg_clear_count[index] = 0;
    for (int index = 0; index < NUM_CORES; index++) clk_clear_count[index] = 0;
    write_reg(ADDR_VREG_FAULT, 32'h1 << (8 + rail));
    write_reg(16'(ADDR_CLK_TIMEOUT + 4 * (core / 32)), 32'h1 << (core % 32));
    for (int index = 0; index < NUM_RAILS; index++) begin
      check(vreg_clear_count[index], (index == rail) ? 1 : 0, $sformatf(
            "vreg_fault_clr pulses of rail %0d", index));
    end
    for (int index = 0; index < NUM_CORES; index++) begin
      check(clk_clear_count[index], (index == core) ? 1 : 0, $sformatf(
            "clk_fault_clr pulses of core %0d", index));
    end
    status.vreg_timeout = '0;
    status.clk_stray = '0;
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // Configuration of the new units, with the apply and snapshot pulses
  task automatic test_unit_cfg_outputs();
    logic [31:0] rdata;
    int unsigned snapshots;
    int rail;
    rail = NUM_RAILS - 1;
    $display("test: configuration outputs of the new units");
    write_reg(16'(ADDR_RM_A11 + 16'h40 * rail + 4 * 9), 32'h8765_4321);
    check(32'(cfg.rm_coef[rail][9]), 32'h8765_4321, "cfg.rm_coef D2 of the last rail");
    write_reg(16'(ADDR_RM_A11 + 4 * 4), 32'hFFF0_0001);
    check(32'(cfg.rm_coef[0][4]), 32'hFFF0_0001, "cfg.rm_coef B1 of rail 0");
    write_reg(ADDR_RM_HORIZON, 32'h0000_00A5);
    check(32'(cfg.rm_horizon), 32'hA5, "cfg.rm_horizon");
    write_reg(ADDR_DROOP_STRETCH, 32'h0000_0A0C);
    check(32'(cfg.stretch_threshold), 32'hC, "cfg.stretch_threshold");
    check(32'(cfg.stretch_release), 32'hA, "cfg.stretch_release");
    write_reg(ADDR_DROOP_THROTTLE, 32'h0000_090E);
    check(32'(cfg.throttle_threshold), 32'hE, "cfg.throttle_threshold");
    check(32'(cfg.throttle_release), 32'h9, "cfg.throttle_release");
    write_reg(ADDR_DROOP_PERSIST, 32'h0000_1234);
    check(32'(cfg.droop_persist), 32'h1234, "cfg.droop_persist");
    write_reg(ADDR_DROOP_RELEASE, 32'h0000_4321);
    check(32'(cfg.droop_release), 32'h4321, "cfg.droop_release");
    write_reg(ADDR_RAMP_CONCURRENT, 32'h0000_0003);
    check(32'(cfg.ramp_concurrent), 32'h3, "cfg.ramp_concurrent");
    write_reg(ADDR_RAMP_BUCKET, 32'h0555_AAAA);
    check(32'(cfg.ramp_bucket), 32'h0555_AAAA, "cfg.ramp_bucket");
    write_reg(ADDR_RAMP_REFILL, 32'h0012_3456);
    check(32'(cfg.ramp_refill), 32'h12_3456, "cfg.ramp_refill");
    write_reg(ADDR_RAMP_TIME, 32'h0000_0077);
    check(32'(cfg.ramp_time), 32'h77, "cfg.ramp_time");
    write_reg(16'(ADDR_RAMP_STEP + 4 * 15), 32'h00AB_CDEF);
    check(32'(cfg.ramp_step[15]), 32'hAB_CDEF, "cfg.ramp_step[15]");
    write_reg(ADDR_IDLE_TIMEOUT, 32'h0000_0099);
    check(32'(cfg.idle_timeout), 32'h99, "cfg.idle_timeout");
    write_reg(ADDR_IDLE_WAKE, 32'h0000_0006);
    check(32'(cfg.wake_level), 32'h6, "cfg.wake_level");
    write_reg(ADDR_TEL_SCALE, 32'h0002_8000);
    check(32'(cfg.tel_scale), 32'h0002_8000, "cfg.tel_scale");

    $display("test: rail model enable, apply and apply pending");
    write_reg(ADDR_RM_CTRL, 32'h0000_0001);
    if (cfg.rm_enable !== 1'b1) fail("cfg.rm_enable not set");
    check_pulse_counts("after the enable");
    write_reg(ADDR_RM_CTRL, 32'h0000_0003);
    check_pulse_counts("after an apply");
    if (cfg.rm_enable !== 1'b1) fail("cfg.rm_enable lost by the apply");
    write_reg(ADDR_RM_CTRL, 32'h0000_0002, 0, 4'b1110);
    write_reg(ADDR_RM_CTRL, 32'h0000_0002, 1, 4'b0001, 3'b000);
    check_pulse_counts("after a strobe-less and an unprivileged apply");
    railstate.apply_pending = 1'b1;
    read_check(ADDR_RM_CTRL, "RM_CTRL with an apply pending");
    read_reg(ADDR_RM_CTRL, rdata);
    check(rdata, 32'h0000_0101, "RM_CTRL.APPLY_PENDING and ENABLE");
    write_reg(ADDR_RM_CTRL, 32'h0000_0100);
    if (cfg.rm_enable !== 1'b0) fail("cfg.rm_enable not cleared");
    railstate.apply_pending = 1'b0;
    read_check(ADDR_RM_CTRL, "RM_CTRL after the copy");

    $display("test: telemetry snapshot pulses");
    snapshots = model_snapshots;
    write_reg(ADDR_TEL_CTRL, 32'h0000_0001);
    write_reg(ADDR_TEL_CTRL, 32'h0000_0000);
    write_reg(ADDR_TEL_CTRL, 32'h0000_0001, 0, 4'b0010);
    write_reg(ADDR_TEL_CTRL, 32'hFFFF_FFFF);
    check_pulse_counts("after the snapshot writes");
    check(model_snapshots - snapshots, 2, "snapshots expected by the model");
    read_check(ADDR_TEL_CTRL, "TEL_CTRL reads 0");
  endtask

  // Sticky status, interrupts and fault clears of the new units
  task automatic test_unit_status();
    logic [31:0] rdata;
    int core;
    int index;
    core  = NUM_CORES - 2;
    index = NUM_RAILS - 1;
    $display("test: rail model overflow and droop status");
    write_reg(ADDR_IRQ_ENABLE, 32'h0000_1C00);
    status.rm_overflow_set[index] = 1'b1;
    status.droop_set[core] = 1'b1;
    @(negedge clk);
    status.rm_overflow_set[index] = 1'b0;
    status.droop_set[core] = 1'b0;
    read_reg(ADDR_RM_OVERFLOW, rdata);
    check(rdata, 32'h1 << index, "RM_OVERFLOW after set");
    read_reg(16'(ADDR_DROOP_STATUS + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "DROOP_STATUS after set");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0000_0C00, "IRQ_STATUS.RM_OVERFLOW and DROOP");
    if (irq !== 1'b1) fail("irq low with RM_OVERFLOW and DROOP enabled");

    hook_overflow = index;
    write_reg(ADDR_RM_OVERFLOW, 32'hFF);
    hook_overflow = -1;
    read_reg(ADDR_RM_OVERFLOW, rdata);
    check(rdata, 32'h1 << index, "RM_OVERFLOW kept by the same-cycle set");
    hook_droop = core;
    write_reg(16'(ADDR_DROOP_STATUS + 4 * (core / 32)), 32'hFFFF_FFFF);
    hook_droop = -1;
    read_reg(16'(ADDR_DROOP_STATUS + 4 * (core / 32)), rdata);
    check(rdata, 32'h1 << (core % 32), "DROOP_STATUS kept by the same-cycle set");
    write_reg(ADDR_RM_OVERFLOW, 32'hFF, 0, 4'h0);
    read_reg(ADDR_RM_OVERFLOW, rdata);
    check(rdata, 32'h1 << index, "RM_OVERFLOW kept by a strobe-less clear");
    write_reg(ADDR_RM_OVERFLOW, 32'hFF);
    write_reg(16'(ADDR_DROOP_STATUS + 4 * (core / 32)), 32'h1 << (core % 32));
    read_reg(ADDR_RM_OVERFLOW, rdata);
    check(rdata, 32'h0, "RM_OVERFLOW cleared");
    read_reg(16'(ADDR_DROOP_STATUS + 4 * (core / 32)), rdata);
    check(rdata, 32'h0, "DROOP_STATUS cleared");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS after the clears");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high after clearing RM_OVERFLOW and DROOP");

    $display("test: idle faults and their clear pulses");
    status.idle_fault[core] = 1'b1;
    status.idle_fault[0] = 1'b1;
    read_reg(16'(ADDR_IDLE_FAULT + 4 * (core / 32)), rdata);
    check(rdata, (32'h1 << (core % 32)) | ((core / 32 == 0) ? 32'h1 : 32'h0), "IDLE_FAULT");
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0000_1000, "IRQ_STATUS.IDLE_FAULT");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with IDLE_FAULT enabled");
    for (int position = 0; position < NUM_CORES; position++) idle_clear_count[position] = 0;
    write_reg(16'(ADDR_IDLE_FAULT + 4 * (core / 32)), 32'h1 << (core % 32));
    write_reg(16'(ADDR_IDLE_FAULT + 4 * (core / 32)), 32'h1 << (core % 32), 0, 4'h0);
    for (int position = 0; position < NUM_CORES; position++) begin
      check(idle_clear_count[position], (position == core) ? 1 : 0, $sformatf(
            "idle_fault_clr pulses of core %0d", position));
    end
    read_reg(16'(ADDR_IDLE_FAULT + 4 * (core / 32)), rdata);
    check(32'(rdata[core%32]), 32'h1, "IDLE_FAULT held by the unit until it clears");
    status.idle_fault = '0;
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS after the unit cleared");
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // Configuration outputs of the policy registers, from the values written
  function automatic void check_policy_outputs(input logic [31:0] count, input logic [31:0] hybrid,
                                               input logic [31:0] classes[8], input string when);
    check(32'(cfg.pol_count), count & 32'h3F, $sformatf("cfg.pol_count %s", when));
    check(32'(cfg.pol_gain), hybrid & 32'hFFFF, $sformatf("cfg.pol_gain %s", when));
    check(32'(cfg.pol_guard), hybrid >> 16, $sformatf("cfg.pol_guard %s", when));
    for (int core = 0; core < NUM_CORES; core++) begin
      check(32'(cfg.pol_class[core]), (classes[core/8] >> (4 * (core % 8))) & 32'hF, $sformatf(
            "cfg.pol_class[%0d] %s", core, when));
    end
  endfunction

  // Policy registers, every policy of CTRL and the package trim
  task automatic test_policies();
    logic [31:0] rdata;
    logic [31:0] count;
    logic [31:0] hybrid;
    logic [31:0] classes[8];
    int unsigned class_words;
    $display("test: policy registers at reset");
    class_words = (NUM_CORES + 7) / 8;
    reset_dut(2);
    count  = 32'h1;
    hybrid = 32'h0;
    foreach (classes[word]) classes[word] = 32'h0;
    read_reg(ADDR_POL_COUNT, rdata);
    check(rdata, count, "POL_COUNT reset value");
    read_reg(ADDR_POL_HYBRID, rdata);
    check(rdata, hybrid, "POL_HYBRID reset value");
    for (int word = 0; word < 8; word++) begin
      logic [15:0] addr;
      addr = 16'(ADDR_POL_CLASS + 4 * word);
      if (word < int'(class_words)) begin
        read_reg(addr, rdata);
        check(rdata, 32'h0, $sformatf("POL_CLASS[%0d] reset value", word));
      end else begin
        if (mapped(addr)) fail($sformatf("POL_CLASS[%0d] mapped past the cores", word));
        read_reg(addr, rdata, 1);
        write_reg(addr, 32'h1111_1111, 1);
      end
    end
    check_policy_outputs(count, hybrid, classes, "at reset");
    check(32'(cfg.policy), 32'(POLICY_EQUAL), "cfg.policy at reset");
    read_reg(ADDR_CAP_PKG_TRIM, rdata);
    check(rdata, 32'h0, "CAP_PKG_TRIM at reset");

    $display("test: policy registers read and write");
    for (int round = 0; round < 6; round++) begin
      logic [31:0] data;
      logic [ 3:0] strb;
      strb = (round < 2) ? 4'hF : 4'($urandom());
      data = $urandom();
      write_reg(ADDR_POL_COUNT, data, 0, strb);
      count = (count & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      data  = $urandom();
      write_reg(ADDR_POL_HYBRID, data, 0, strb);
      hybrid = (hybrid & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      for (int word = 0; word < int'(class_words); word++) begin
        data = $urandom();
        write_reg(16'(ADDR_POL_CLASS + 4 * word), data, 0, strb);
        classes[word] = (classes[word] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      end
      read_reg(ADDR_POL_COUNT, rdata);
      check(rdata, count & 32'h3F, "POL_COUNT after a write");
      read_reg(ADDR_POL_HYBRID, rdata);
      check(rdata, hybrid, "POL_HYBRID after a write");
      for (int word = 0; word < int'(class_words); word++) begin
        read_reg(16'(ADDR_POL_CLASS + 4 * word), rdata);
        check(rdata, classes[word], $sformatf("POL_CLASS[%0d] after a write", word));
      end
      check_policy_outputs(count, hybrid, classes, $sformatf("after write round %0d", round));
    end
    write_reg(ADDR_POL_HYBRID, ~hybrid, 1, 4'hF, 3'b000);
    check_policy_outputs(count, hybrid, classes, "after an unprivileged write");

    $display("test: CTRL accepts policies 0 to 5 and refuses 6 and 7");
    for (int policy = 0; policy < 8; policy++) begin
      logic [31:0] held;
      read_reg(ADDR_CTRL, held);
      write_reg(ADDR_CTRL, 32'(policy) << 4, policy > 5);
      read_check(ADDR_CTRL, $sformatf("CTRL after a write of policy %0d", policy));
      read_reg(ADDR_CTRL, rdata);
      if (policy > 5) begin
        check(rdata, held, $sformatf("CTRL after the refused policy %0d", policy));
      end else begin
        check(rdata[6:4], 32'(policy), $sformatf("CTRL.POLICY after policy %0d", policy));
      end
      check(32'(cfg.policy), 32'(rdata[6:4]), $sformatf("cfg.policy after policy %0d", policy));
    end
    write_reg(ADDR_CTRL, 32'h0000_0070, 0, 4'b0010);
    read_check(ADDR_CTRL, "CTRL after policy 7 without lane 0");
    write_reg(ADDR_CTRL, 32'h0000_0000);

    $display("test: CAP_PKG_TRIM follows budget.pkg_trim");
    foreach (classes[word]) begin
      budget.pkg_trim = budget_t'($urandom());
      if (word == 0) budget.pkg_trim = '1;
      read_check(ADDR_CAP_PKG_TRIM, "CAP_PKG_TRIM");
    end
    write_reg(ADDR_CAP_PKG_TRIM, 32'h0000_0001, 1);
    read_check(ADDR_CAP_PKG_TRIM, "CAP_PKG_TRIM after a write");
    budget.pkg_trim = '0;
    reset_dut(2);
  endtask

  // Telemetry counters through the read port
  task automatic test_telemetry();
    logic [31:0] rdata;
    int unsigned starts;
    logic [15:0] probes[$];
    $display("test: telemetry reads before and after a snapshot");
    reset_dut(2);
    probes = '{
        ADDR_TEL_PKG_ENERGY_LO,
        ADDR_TEL_PKG_ENERGY_HI,
        16'(ADDR_TEL_CORE_ENERGY_HI + 8 * (NUM_CORES - 1)),
        16'(ADDR_TEL_RAIL_ENERGY_LO + 8 * (NUM_RAILS - 1)),
        16'(ADDR_TEL_RES_PGATED_HI + 16'h20 * (NUM_CORES - 1)),
        16'(ADDR_TEL_THR_RAMP_HI + 16'h40 * (NUM_CORES - 1)),
        ADDR_TEL_THR_PKG_LO
    };
    foreach (probes[index]) begin
      tel_latency = 1 + (index % 4);
      read_reg(probes[index], rdata);
      check(rdata, 32'h0, $sformatf("telemetry 0x%04x before the first snapshot", probes[index]));
    end
    write_reg(ADDR_TEL_CTRL, 32'h1);
    for (int unsigned latency = 1; latency <= 4; latency++) begin
      tel_latency = latency;
      foreach (probes[index])
      read_check(probes[index], $sformatf("telemetry, latency %0d", latency));
    end
    write_reg(ADDR_TEL_CTRL, 32'h1);
    foreach (probes[index]) read_check(probes[index], "telemetry after a second snapshot");
    tel_latency = 1;

    $display("test: unmapped telemetry words end in PSLVERR without a read of the unit");
    starts = tel_starts;
    read_reg(16'h6008, rdata, 1);
    read_reg(16'h6018, rdata, 1);
    read_reg(16'(ADDR_TEL_CORE_ENERGY_LO + 8 * NUM_CORES), rdata, NUM_CORES < 64);
    read_reg(16'(ADDR_TEL_RAIL_ENERGY_LO + 8 * NUM_RAILS), rdata, 1);
    read_reg(16'(ADDR_TEL_RES_ACTIVE_LO + 16'h18), rdata, 1);
    read_reg(16'(ADDR_TEL_THR_PKG_LO + 16'h30), rdata, 1);
    read_reg(16'(ADDR_TEL_THR_PKG_LO + 16'h40 * NUM_CORES), rdata, 1);
    write_reg(ADDR_TEL_PKG_ENERGY_LO, 32'h0, 1);
    check(tel_starts - starts, (NUM_CORES < 64) ? 0 : 1, "telemetry starts of unmapped reads");
    check_pulse_counts("after the telemetry test");
  endtask

  // Observation spaces and counters
  task automatic test_observation();
    $display("test: observation reads and counters");
    for (int core = 0; core < NUM_CORES; core++) begin
      est.power[core] = 24'(32'h10_0000 + core * 32'h1357);
      est.current[core] = 24'(32'h20_0000 + core * 32'h2468);
      est.activity[core] = 24'(32'h30_0000 + core * 32'h1111);
      est.leakage[core] = 24'(32'h40_0000 + core * 32'h0101);
      est.level[core] = 4'(core + 1);
      est.gated[core] = core[0];
      temp.temp[core] = 10'(core * 13);
      temp.trip[core] = core[1];
      opstate.level[core] = 4'(core);
      opstate.ceiling[core] = 4'(core + 2);
      opstate.committed[core] = 4'(core + 3);
      opstate.core_fault[core] = core[2];
      target.level[core] = 4'(core + 5);
      target.reason[core] = limit_e'(core % 5);
      target.budget[core] = 24'(32'h50_0000 + core * 32'h77);
      budget.thermal_budget[core] = 24'(32'h60_0000 + core * 32'h99);
    end
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      est.rail_power[rail] = 27'(32'h400_0000 + rail * 32'h12345);
      est.rail_current[rail] = 27'(32'h500_0000 + rail * 32'h23456);
      est.rail_vavg[rail] = 16'(32'h8000 + rail * 32'h111);
      est.rail_scale[rail] = 16'(32'h4000 + rail * 32'h222);
      est.rail_recip[rail] = 23'(32'h50_0000 + rail * 32'h333);
      opstate.vforce[rail] = 16'(32'h9000 + rail * 32'h444);
      opstate.setpoint[rail] = 8'(rail * 17);
      opstate.vfloor[rail] = 8'(rail * 5);
      opstate.rail_fault[rail] = rail[0];
      budget.rail_budget[rail] = 30'(32'h1000_0000 + rail * 32'h5555);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      droop_cap.cap[core] = 4'(15 - core);
      droop.stretch[core] = core[0];
      droop.throttle[core] = core[1];
      droop.hold[core] = core[2];
      droop.active[core] = core[3];
      droop.escalations[core] = 8'(core * 7 + 1);
      idle.state[core] = idle_state_e'(core % 4);
      idle.powered[core] = core[1];
      idle.waking[core] = core[2];
      status.idle_fault[core] = core[3];
      ramp.hold[core] = core[4];
      idle_cap.cap[core] = 4'(core + 9);
    end
    for (int index = 0; index < NUM_RAILS; index++) begin
      railstate.voltage[index] = 16'(32'hA000 + index * 32'h1357);
      railstate.droop[index] = index[0] ? 17'(-(index * 100 + 3)) : 17'(index * 211 + 5);
      railstate.margin[index] = index[1] ? 17'(-(index * 77 + 1)) : 17'(32'hFFFF - index);
      ramp.waiting[index] = 5'(index * 3 + 1);
      ramp.active[index] = 4'(index + 2);
      ramp.longest_wait[index] = 16'(32'hF000 + index * 32'h111);
      ramp.tokens[index] = 27'(32'h7FF_FFFF - index * 32'h12345);
    end
    est.pkg_power = 30'h2ABC_DEF1;
    budget.pkg_grant = 30'h1234_5678;
    opstate.init_done = 1'b1;
    foreach (entries[index]) begin
      if ((entries[index].flags & FLAG_SLOW) != 0) read_check(entries[index].addr, "observation");
    end
    read_check(ADDR_PKG_POWER, "package power");
    read_check(ADDR_PKG_GRANT, "package grant");
    read_check(ADDR_STATUS, "init done");
    repeat (5) pulse_close();
    repeat (3) begin
      status.period_tick = 1'b1;
      @(negedge clk);
      status.period_tick = 1'b0;
      model_periods++;
    end
    read_check(ADDR_WINDOW_COUNT, "window count");
    read_check(ADDR_PERIOD_COUNT, "period count");
    status.idle_fault = '0;
  endtask

  // Drive the predictor terms in use, with a capping result pulse when asked
  task automatic drive_pred_terms(input int seed, input bit pulse);
    budget.pkg_used_delta = (PKG_POWER_W + 1)'(seed[0] ? -(seed * 32'h12_3457) : seed * 32'h1F_0F0F);
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      budget.rail_used_delta[rail] = (RAIL_CURRENT_W + 1)'(((rail + seed) % 2 == 1) ?
          -((rail + 1) * 32'h3_4567 + seed) : (rail + 1) * 32'h7_ABCD + seed);
    end
    if (!pulse) return;
    budget.valid = 1'b1;
    @(negedge clk);
    budget.valid = 1'b0;
    model_value[int'(ADDR_CAP_PKG_DELTA)] = 32'(budget.pkg_used_delta);
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      model_value[int'(ADDR_CAP_RAIL_DELTA)+4*rail] = 32'(budget.rail_used_delta[rail]);
    end
  endtask

  // Predictor terms change only with the capping result and read sign-extended
  task automatic test_pred_terms();
    $display("test: predictor terms held from the capping result");
    drive_pred_terms(3, 1'b0);
    read_check(ADDR_CAP_PKG_DELTA, "package term before a capping result");
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      read_check(ADDR_CAP_RAIL_DELTA + 16'(4 * rail), "rail term before a capping result");
    end
    for (int seed = 1; seed <= 4; seed++) begin
      drive_pred_terms(seed, 1'b1);
      if (seed == 1 && model_value[int'(ADDR_CAP_PKG_DELTA)][31] != 1'b1) begin
        fail("the package term of the first pulse is not negative");
      end
      drive_pred_terms(seed + 10, 1'b0);
      read_check(ADDR_CAP_PKG_DELTA, "package term after a capping result");
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        read_check(ADDR_CAP_RAIL_DELTA + 16'(4 * rail), "rail term after a capping result");
      end
    end
  endtask

  // Reset in mid-transfer and an access in the first cycle after reset
  task automatic test_reset_traffic();
    logic [31:0] rdata;
    $display("test: reset in mid-traffic");
    write_reg(ADDR_THERM_FILTER, 32'h5);

    // Reset during the access phase of a write
    psel = 1'b1;
    penable = 1'b0;
    paddr = ADDR_SEQ_SETTLE;
    pwrite = 1'b1;
    pwdata = 32'h0000_BEEF;
    pstrb = 4'hF;
    pprot = 3'b001;
    rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b0) fail("PREADY high in the first reset cycle");
    reset_dut(3);
    check(32'(cfg.settle), RESET_SEQ_SETTLE, "cfg.settle after reset during a write");
    check(32'(cfg.filt_shift), RESET_THERM_FILTER, "cfg.filt_shift after reset");

    // Access phase in the first cycle after reset
    psel = 1'b1;
    penable = 1'b1;
    paddr = ADDR_ID;
    pwrite = 1'b0;
    @(negedge clk);
    if (pready !== 1'b1) fail("access in the first cycle after reset not answered");
    check(prdata, RESET_ID, "ID read in the first cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Reset during an observation read
    psel = 1'b1;
    penable = 1'b0;
    paddr = ADDR_CORE_POWER;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    reset_dut(2);

    // Setup in the first cycle after reset
    write_reg(ADDR_CAP_CORE_MAX, 32'h0000_4321);
    read_check(ADDR_CAP_CORE_MAX, "first access after reset");
    read_reg(ADDR_TABLE_CTRL, rdata);
    check(rdata, 32'h0, "TABLE_CTRL after reset");
  endtask

  // IRQ_STATUS.CRITICAL through resets (interface chapter, Status and interrupts)
  // temp.critical stands for the thermal manager's latch: kept through a reset of the block
  // alone, cleared at the first edge of a power-on reset.
  task automatic reset_kind(input bit warm, input int cycles);
    warm_rst = warm;
    reset_dut(cycles);
    warm_rst = 1'b0;
  endtask

  task automatic test_crit_reset();
    logic [31:0] rdata;
    $display("test: IRQ_STATUS.CRITICAL through resets of the block alone and power-on resets");
    temp.critical = 1'b1;
    status.critical_set = 1'b1;
    @(negedge clk);
    status.critical_set = 1'b0;
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h2, "IRQ_STATUS after critical_set");
    write_reg(ADDR_IRQ_ENABLE, 32'h2);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with CRITICAL set and enabled");

    // The first read is set up in the first cycle after reset
    reset_kind(1'b1, 6);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h2, "IRQ_STATUS after a reset of the block alone that kept the shutdown");
    read_reg(ADDR_IRQ_ENABLE, rdata);
    check(rdata, 32'h0, "IRQ_ENABLE after a reset of the block alone");
    if (irq !== 1'b0) fail("irq high after a reset of the block alone with no enable");
    write_reg(ADDR_IRQ_ENABLE, 32'h2);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq low with the kept CRITICAL enabled");

    // A clear holds while the shutdown stays, because critical_set does not pulse again
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    repeat (8) @(negedge clk);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS cleared while the shutdown stays");
    if (irq !== 1'b0) fail("irq high after CRITICAL was cleared");

    // Every reset of the block alone loads the bit from the shutdown, a one-cycle reset too
    reset_kind(1'b1, 1);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h2, "IRQ_STATUS after a one-cycle reset of the block alone");
    temp.critical = 1'b0;
    reset_kind(1'b1, 3);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS after a reset of the block alone with no shutdown");

    // A power-on reset clears it, although the latch still shows in its first cycle
    temp.critical = 1'b1;
    status.critical_set = 1'b1;
    @(negedge clk);
    status.critical_set = 1'b0;
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h2, "IRQ_STATUS after a second critical_set");
    rst_n = 1'b0;
    @(negedge clk);
    temp.critical = 1'b0;
    reset_kind(1'b0, 3);
    read_reg(ADDR_IRQ_STATUS, rdata);
    check(rdata, 32'h0, "IRQ_STATUS after a power-on reset");
  endtask

  // Random traffic against the model
  task automatic test_random();
    int unsigned errors_seen;
    $display("test: %0d random transfers", RANDOM_TRANSFERS);
    random_close = 1;
    errors_seen  = 0;
    for (int unsigned count = 0; count < RANDOM_TRANSFERS; count++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic [3:0] strb;
      logic [2:0] prot;
      logic [31:0] rdata;
      logic [31:0] expected;
      bit expect_error;
      bit refusal;
      bit error;
      int waits;
      bit write;
      if ($urandom_range(0, 9) == 0) begin
        addr = 16'($urandom());
      end else if ($urandom_range(0, 3) == 0) begin
        addr = ($urandom_range(0, 1) == 1) ? ADDR_CTRL : ADDR_TABLE_CTRL;
      end else begin
        addr = entries[$urandom_range(0, entries.size()-1)].addr;
      end
      write = $urandom_range(0, 1) == 1;
      data  = $urandom();
      if (addr == ADDR_CTRL && $urandom_range(0, 1) == 1) data[6:4] = 0;
      strb = 4'($urandom());
      prot = 3'($urandom());
      if ($urandom_range(0, 3) != 0) prot[0] = 1'b1;
      tel_latency = $urandom_range(1, 4);
      expect_error = model_error(write, addr, data, strb, prot);
      refusal = model_loop_refusal(write, addr, data, strb, prot);
      expected = (!write && !expect_error) ? model_read(addr) : 32'h0;
      apb(write, addr, data, strb, prot, rdata, error, waits);
      if (refusal) model_loop_refused = 1;
      if (error != expect_error) begin
        fail($sformatf(
             "random %s 0x%04x data 0x%08x strb %b prot %b: PSLVERR %0d, expected %0d",
             write ? "write" : "read",
             addr,
             data,
             strb,
             prot,
             error,
             expect_error
             ));
      end
      if (!write && !expect_error) check(rdata, expected, $sformatf("random read 0x%04x", addr));
      if (error) errors_seen++;
      if (count % 5000 == 4999) begin
        $display("  %0d transfers, %0d ended in PSLVERR, %0d errors so far", count + 1,
                 errors_seen, error_count);
      end
    end
    random_close = 0;
    tel_latency  = 1;
    foreach (entries[index]) read_check(entries[index].addr, "final sweep");
    check_pulse_counts("after random traffic");
  endtask

  initial begin
    rst_n = 1'b0;
    warm_rst = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    hook_close = 0;
    hook_trip = -1;
    hook_rail = -1;
    hook_overflow = -1;
    hook_droop = -1;
    tel_latency = 1;
    tel_starts = 0;
    apply_count = 0;
    snapshot_count = 0;
    random_close = 0;
    error_count = 0;
    clear_inputs();
    load_table();
    $display("build %s: %0d cores, %0d rails, %0d events", BUILD_NAME, NUM_CORES, NUM_RAILS,
             NUM_EVENTS);
    @(negedge clk);
    reset_dut(4);
    if ($test$plusargs("table_banks")) begin
      test_table_banks();
    end else if ($test$plusargs("crit_reset")) begin
      test_crit_reset();
    end else begin
      test_reset_values();
      test_droop_cap_reset();
      test_loop_refusal();
      test_table_check_random();
      test_unmapped();
      test_access_types();
      check_pulse_counts("after the access types");
      test_cfg_outputs();
      test_unit_cfg_outputs();
      test_lock();
      test_swap();
      test_status();
      test_unit_status();
      test_policies();
      test_telemetry();
      test_observation();
      test_pred_terms();
      test_reset_traffic();
      test_random();
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
