// Restart guard, op-point table check and idle waits after reset

// Error status of an enable refused for the op-point table. The register designer chooses the
// bit, so these two lines are the only place that names it.
localparam logic [15:0] REG_OP_TABLE_ERROR = REG_IRQ_STATUS;
localparam int unsigned OP_TABLE_ERROR_BIT = 13;

// Fault summary bits of the handshake channels
localparam logic [31:0] RESTART_FAULT_IRQS = 32'h0000_03C0;

// Top regulator code in rail codes, the voltage in force before the first acknowledge
localparam int unsigned RESTART_TOP_VFORCE = ((1 << VCODE_W) - 1) * VRAIL_PER_VCODE;

// Cycles the design may take beyond a timeout to show a fault on the bus or on irq
localparam int unsigned RESTART_FAULT_SLACK = 40;

// Cycles of the guard that the checker forgives, for registered counters
localparam int unsigned RESTART_GUARD_SLACK = 2;

// Delay after reset of the acknowledge of a request that the reset cut
localparam int unsigned RESTART_LATE_ACK = 200;

// First cycle and count of what each channel did since the last reset
bit guard_watch = 1'b0;
int unsigned guard_errors = 0;
longint unsigned vreg_low_cycles[NUM_RAILS];
longint unsigned clk_low_cycles[NUM_CORES];
bit vreg_asked[NUM_RAILS];
bit clk_asked[NUM_CORES];
longint unsigned vreg_first_request[NUM_RAILS];
longint unsigned clk_first_request[NUM_CORES];
longint unsigned vreg_ack_rise[NUM_RAILS];
longint unsigned vreg_ack_fall[NUM_RAILS];
longint unsigned vreg_fall_before_request[NUM_RAILS];
bit vreg_acked[NUM_RAILS];
longint unsigned vreg_first_ack[NUM_RAILS];
bit vreg_ack_before[NUM_RAILS];
bit irq_seen;
longint unsigned irq_first_cycle;

// Cycle in which a test made an acknowledge rise and stick, set from a process of its own
longint unsigned stuck_rise_cycle;

// Report a first request whose acknowledge was not low for a full timeout
function automatic void guard_error(string device, int unsigned index, longint unsigned low,
                                    int unsigned timeout);
  guard_errors++;
  if (guard_errors <= 10) begin
    report_error($sformatf(
                 "guard: %s %0d raised its first request after reset with the acknowledge low for %0d cycles, expected at least %0d",
                 device,
                 index,
                 low,
                 timeout
                 ));
  end
endfunction

// Follow each channel's acknowledge from reset to its first request
always @(posedge clk) begin
  if (!rst_n) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      vreg_low_cycles[r] = 0;
      vreg_asked[r] = 1'b0;
      vreg_first_request[r] = 0;
      vreg_ack_rise[r] = 0;
      vreg_ack_fall[r] = 0;
      vreg_fall_before_request[r] = 0;
      vreg_acked[r] = 1'b0;
      vreg_first_ack[r] = 0;
      vreg_ack_before[r] = vreg_ack[r];
    end
    for (int c = 0; c < core_count; c++) begin
      clk_low_cycles[c] = 0;
      clk_asked[c] = 1'b0;
      clk_first_request[c] = 0;
    end
    irq_seen = 1'b0;
  end else begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vreg_req[r] && !vreg_asked[r]) begin
        vreg_asked[r] = 1'b1;
        vreg_first_request[r] = cycle;
        vreg_fall_before_request[r] = vreg_ack_fall[r];
        if (guard_watch && vreg_low_cycles[r] + RESTART_GUARD_SLACK < u_checks.vreg_timeout) begin
          guard_error("vreg", r, vreg_low_cycles[r], u_checks.vreg_timeout);
        end
      end
      if (vreg_ack[r] && !vreg_ack_before[r]) vreg_ack_rise[r] = cycle;
      if (!vreg_ack[r] && vreg_ack_before[r]) vreg_ack_fall[r] = cycle;
      if (vreg_ack[r] && !vreg_acked[r]) begin
        vreg_acked[r] = 1'b1;
        vreg_first_ack[r] = cycle;
      end
      vreg_ack_before[r] = vreg_ack[r];
      vreg_low_cycles[r] = vreg_ack[r] ? 0 : vreg_low_cycles[r] + 1;
    end
    for (int c = 0; c < core_count; c++) begin
      if (clkgen_req[c] && !clk_asked[c]) begin
        clk_asked[c] = 1'b1;
        clk_first_request[c] = cycle;
        if (guard_watch && clk_low_cycles[c] + RESTART_GUARD_SLACK < u_checks.clk_timeout) begin
          guard_error("clkgen", c, clk_low_cycles[c], u_checks.clk_timeout);
        end
      end
      clk_low_cycles[c] = clkgen_ack[c] ? 0 : clk_low_cycles[c] + 1;
    end
    if (irq && !irq_seen) begin
      irq_seen = 1'b1;
      irq_first_cycle = cycle;
    end
  end
end

// Read every handshake fault word and compare the set bits with the expected ones
task automatic check_channel_faults(logic [NUM_RAILS-1:0] vreg_expected,
                                    logic [NUM_CORES-1:0] clk_expected, string what);
  logic [31:0] data;
  logic [63:0] padded;
  logic [63:0] timeouts;
  logic [63:0] strays;
  u_apb.read(REG_VREG_FAULT, data);
  if ((data[7:0] | data[15:8]) != 8'(vreg_expected)) begin
    report_error($sformatf(
                 "%s: VREG_FAULT reads 0x%04h, expected faults on rails 0x%02h", what, data[15:0],
                 vreg_expected));
  end
  padded = 64'(clk_expected);
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.read(REG_CLK_TIMEOUT + 16'(4 * w), data);
    timeouts[32*w+:32] = data;
    u_apb.read(REG_CLK_STRAY + 16'(4 * w), data);
    strays[32*w+:32] = data;
    if ((timeouts[32*w+:32] | strays[32*w+:32]) != padded[32*w+:32]) begin
      report_error($sformatf(
                   "%s: CLK_TIMEOUT[%0d] 0x%08h, CLK_STRAY[%0d] 0x%08h, expected faults on cores 0x%08h",
                   what,
                   w,
                   timeouts[32*w+:32],
                   w,
                   strays[32*w+:32],
                   padded[32*w+:32]
                   ));
    end
  end
endtask

// Clear every handshake fault
task automatic clear_channel_faults();
  u_apb.write(REG_VREG_FAULT, 32'hFFFF);
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.write(REG_CLK_TIMEOUT + 16'(4 * w), 32'hFFFF_FFFF);
    u_apb.write(REG_CLK_STRAY + 16'(4 * w), 32'hFFFF_FFFF);
  end
endtask

// Program what the sequencer needs and enable the loop as early as firmware can
task automatic quick_enable();
  u_apb.write(REG_SEQ_VREG_TIMEOUT, SEQ_VREG_TIMEOUT);
  u_apb.write(REG_SEQ_CLK_TIMEOUT, SEQ_CLK_TIMEOUT);
  u_apb.write(REG_IRQ_ENABLE, RESTART_FAULT_IRQS);
  program_op_table();
  u_apb.write(REG_SEQ_SLEW, slew_step);
  u_apb.write(REG_SEQ_SETTLE, SEQ_SETTLE);
  enable_loop();
endtask

// Reset of the block alone in a regulator handshake that the regulator finishes after the reset
task automatic test_restart_late_ack();
  localparam int unsigned RAIL = 0;
  logic [NUM_CORES-1:0] cores;
  longint unsigned start;
  longint unsigned release_cycle;
  longint unsigned enabled;
  int unsigned code;

  cores = rail_cores(RAIL);
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(4);

  // Pin the rail's cores at level 1, so that its next request lowers it
  for (int c = 0; c < core_count; c++) if (cores[c]) set_core_limits(c, 0, 1);
  $display("tb: cycle %0d rail %0d cores pinned at level 1, regulator at code %0d", cycle, RAIL,
           u_vreg.target_code[RAIL]);
  start = cycle;
  while (!(vreg_req[RAIL] && u_vreg.taking(RAIL) &&
           vreg_code[RAIL*VCODE_W+:VCODE_W] < u_vreg.target_code[RAIL]) &&
         cycle - start < 8 * PERIOD_CYCLES) begin
    @(negedge clk);
  end
  if (!vreg_req[RAIL]) begin
    report_error($sformatf("rail %0d issued no decrease in %0d cycles", RAIL, 8 * PERIOD_CYCLES));
    return;
  end
  code = vreg_code[RAIL*VCODE_W+:VCODE_W];
  wait_cycles(4);
  $display("tb: cycle %0d rail %0d decrease to code %0d in its handshake, regulator at %0d", cycle,
           RAIL, code, u_vreg.voltage[RAIL] / VRAIL_PER_VCODE);

  // Reset the block alone and let the regulator take the cut request late
  guard_watch = 1'b1;
  warm_reset(8, "regulator handshake");
  release_cycle = cycle;
  after_warm_reset();
  if (!u_vreg.taking(RAIL)) begin
    report_error($sformatf("rail %0d regulator finished before the reset ended", RAIL));
  end
  u_vreg.finish_in(RAIL, RESTART_LATE_ACK);
  $display("tb: cycle %0d regulator %0d will acknowledge %0d cycles after the reset", cycle, RAIL,
           RESTART_LATE_ACK);

  // Enable before the late acknowledge, then program the rest
  quick_enable();
  enabled = cycle;
  if (enabled >= release_cycle + RESTART_LATE_ACK) begin
    report_error("the loop was enabled after the late acknowledge");
  end
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  wait_init_done(60000);
  wait_periods(4);

  // The late acknowledge came after the reset and was waited out
  $display("tb: rail %0d late acknowledge fell at release + %0d, first request at release + %0d",
           RAIL, longint'(vreg_fall_before_request[RAIL]) - longint'(release_cycle),
           vreg_first_request[RAIL] - release_cycle);
  if (vreg_fall_before_request[RAIL] <= release_cycle) begin
    report_error($sformatf(
                 "rail %0d: first request at release + %0d, before the late acknowledge had come and gone",
                 RAIL,
                 vreg_first_request[RAIL] - release_cycle
                 ));
  end
  if (!vreg_asked[RAIL]) begin
    report_error($sformatf("rail %0d: no request after the reset", RAIL));
  end else if (vreg_first_request[RAIL] + RESTART_GUARD_SLACK <
               vreg_fall_before_request[RAIL] + SEQ_VREG_TIMEOUT) begin
    report_error($sformatf(
                 "rail %0d: first request %0d cycles after the late acknowledge fell, expected at least %0d",
                 RAIL,
                 longint'(vreg_first_request[RAIL]) - longint'(vreg_fall_before_request[RAIL]),
                 SEQ_VREG_TIMEOUT
                 ));
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: rail %0d first request at release + %0d", r, vreg_first_request[r] - release_cycle);
  end

  // No fault and no interrupt, and every rail stayed safe
  check_channel_faults('0, '0, "after the late acknowledge");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, RESTART_FAULT_IRQS, "IRQ_STATUS faults after the late acknowledge");
  if (irq_seen) report_error($sformatf("irq rose at release + %0d", irq_first_cycle - release_cycle));
  if (u_checks.safety_errors != 0) begin
    report_error($sformatf("%0d voltage safety errors around the reset", u_checks.safety_errors));
  end
  $display("tb: %0d guard errors, %0d safety errors, margin at least %.3f mV", guard_errors,
           u_checks.safety_errors, u_checks.worst_margin_mv);
  guard_watch = 1'b0;
endtask

// Acknowledges stuck high from before a power-on reset, and one that rises after it and sticks
task automatic test_restart_stuck_ack();
  localparam int unsigned RAIL = 0;
  localparam int unsigned CORE = 1;
  localparam int unsigned LATE_RISE = 100;
  int unsigned late_rail;
  longint unsigned release_cycle;
  longint unsigned vreg_seen;
  longint unsigned clk_seen;
  longint unsigned late_seen;
  longint unsigned earliest;
  longint unsigned latest;
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  logic [NUM_RAILS-1:0] stuck_rails;

  late_rail = NUM_RAILS - 1;
  stuck_rise_cycle = 0;
  stuck_rails = '0;
  stuck_rails[RAIL] = 1'b1;
  stuck_rails[late_rail] = 1'b1;
  set_equal_load(200);

  // Rail 0 and core 1 hold their acknowledges high through the reset
  $display("tb: rail %0d and core %0d acknowledges stuck high from before the reset", RAIL, CORE);
  u_vreg.mode[RAIL] = DEV_STUCK_ACK;
  u_clkgen.mode[CORE] = DEV_STUCK_ACK;
  wait_cycles(2);
  guard_watch = 1'b1;
  apply_reset();
  release_cycle = cycle;

  // The last rail's acknowledge rises after the reset and stays high
  fork
    begin
      wait_cycles(LATE_RISE);
      u_vreg.mode[NUM_RAILS-1] = DEV_STUCK_ACK;
      stuck_rise_cycle = cycle;
      $display("tb: cycle %0d rail %0d acknowledge rises and sticks", cycle, late_rail);
    end
  join_none
  quick_enable();
  $display("tb: cycle %0d loop enabled at release + %0d", cycle, cycle - release_cycle);

  // Poll the fault words until one timeout after the late rise and some more
  vreg_seen = 0;
  clk_seen = 0;
  late_seen = 0;
  addrs = new[2];
  addrs[0] = REG_VREG_FAULT;
  addrs[1] = REG_CLK_TIMEOUT + 16'(4 * (CORE / 32));
  while (cycle < release_cycle + LATE_RISE + 2 * SEQ_VREG_TIMEOUT) begin
    u_apb.read_burst(addrs, words, sampled);
    if (vreg_seen == 0 && (words[0][RAIL] || words[0][8+RAIL])) vreg_seen = sampled[0];
    if (clk_seen == 0 && words[1][CORE%32]) clk_seen = sampled[1];
    if (late_seen == 0 && (words[0][late_rail] || words[0][8+late_rail])) late_seen = sampled[0];
  end
  $display("tb: faults seen at release + %0d (rail %0d), + %0d (core %0d), + %0d (rail %0d, rose at + %0d), irq at + %0d",
           vreg_seen - release_cycle, RAIL, clk_seen - release_cycle, CORE,
           late_seen - release_cycle, late_rail, stuck_rise_cycle - release_cycle,
           irq_first_cycle - release_cycle);

  // One timeout after reset for the stuck ones, one after the rise for the late one
  earliest = release_cycle + SEQ_VREG_TIMEOUT - RESTART_GUARD_SLACK;
  latest = release_cycle + SEQ_VREG_TIMEOUT + RESTART_FAULT_SLACK;
  if (vreg_seen == 0 || vreg_seen < earliest || vreg_seen > latest) begin
    report_error($sformatf(
                 "rail %0d stuck acknowledge: fault seen at release + %0d, expected within %0d..%0d",
                 RAIL,
                 (vreg_seen == 0) ? -1 : longint'(vreg_seen - release_cycle),
                 SEQ_VREG_TIMEOUT - RESTART_GUARD_SLACK,
                 SEQ_VREG_TIMEOUT + RESTART_FAULT_SLACK
                 ));
  end
  if (clk_seen == 0 || clk_seen < earliest || clk_seen > latest) begin
    report_error($sformatf(
                 "core %0d stuck acknowledge: CLK_TIMEOUT seen at release + %0d, expected within %0d..%0d",
                 CORE,
                 (clk_seen == 0) ? -1 : longint'(clk_seen - release_cycle),
                 SEQ_CLK_TIMEOUT - RESTART_GUARD_SLACK,
                 SEQ_CLK_TIMEOUT + RESTART_FAULT_SLACK
                 ));
  end
  if (!irq_seen || irq_first_cycle < earliest || irq_first_cycle > latest) begin
    report_error($sformatf(
                 "irq first high at release + %0d, expected within %0d..%0d",
                 irq_seen ? longint'(irq_first_cycle - release_cycle) : -1,
                 SEQ_VREG_TIMEOUT - RESTART_GUARD_SLACK,
                 SEQ_VREG_TIMEOUT + RESTART_FAULT_SLACK
                 ));
  end
  if (late_seen == 0 || late_seen < stuck_rise_cycle + SEQ_VREG_TIMEOUT - RESTART_GUARD_SLACK ||
      late_seen > stuck_rise_cycle + SEQ_VREG_TIMEOUT + RESTART_FAULT_SLACK) begin
    report_error($sformatf(
                 "rail %0d acknowledge stuck from release + %0d: fault seen at release + %0d, expected one timeout after the rise",
                 late_rail,
                 stuck_rise_cycle - release_cycle,
                 (late_seen == 0) ? -1 : longint'(late_seen - release_cycle)
                 ));
  end
  u_apb.read_check(REG_VREG_FAULT, 32'(1 << RAIL), 32'(1 << (8 + RAIL)) | 32'(1 << RAIL),
                   "VREG_FAULT of a stuck acknowledge (timeout, not stray)");
  u_apb.read_check(REG_CLK_STRAY + 16'(4 * (CORE / 32)), 32'h0, 32'(1 << (CORE % 32)),
                   "CLK_STRAY of a stuck acknowledge");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0000_0140, 32'h0000_0140,
                   "IRQ_STATUS.VREG_TIMEOUT and CLK_TIMEOUT");
  if (!irq) report_error("irq low with handshake faults enabled and set");

  // No request on a stuck channel
  wait_cycles(2000);
  if (vreg_asked[RAIL] || vreg_asked[late_rail] || clk_asked[CORE]) begin
    report_error($sformatf(
                 "request on a stuck channel: rail %0d %0d, rail %0d %0d, core %0d %0d",
                 RAIL,
                 vreg_asked[RAIL],
                 late_rail,
                 vreg_asked[late_rail],
                 CORE,
                 clk_asked[CORE]
                 ));
  end

  // Free the acknowledges and clear: each first request waits a full timeout, then the
  // initialization ends
  u_vreg.mode[RAIL] = DEV_NORMAL;
  u_vreg.mode[late_rail] = DEV_NORMAL;
  u_clkgen.mode[CORE] = DEV_NORMAL;
  wait (vreg_ack == '0 && clkgen_ack[CORE] == 1'b0);
  wait_cycles(4);
  $display("tb: cycle %0d acknowledges low, faults cleared", cycle);
  clear_channel_faults();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  wait_init_done(60000);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!stuck_rails[r]) continue;
    $display("tb: rail %0d acknowledge fell at release + %0d, first request at release + %0d", r,
             longint'(vreg_fall_before_request[r]) - longint'(release_cycle),
             vreg_first_request[r] - release_cycle);
    if (!vreg_asked[r]) report_error($sformatf("rail %0d: no request after the clear", r));
  end
  if (!clk_asked[CORE]) report_error($sformatf("core %0d: no request after the clear", CORE));
  check_channel_faults('0, '0, "after the clear");
  $display("tb: %0d guard errors", guard_errors);
  guard_watch = 1'b0;
endtask

// Op-point table word of a level
function automatic logic [31:0] op_point_word(int unsigned vmin, int unsigned clk_code);
  return {16'h0, 8'(vmin), 8'(clk_code)};
endfunction

// Enable against a table that is not valid: refused, error status and irq, and the loop stays off
task automatic check_refused_enable(string what);
  localparam int unsigned WATCH = 1500;
  logic [31:0] data;
  logic error;
  bit completed;
  longint unsigned start;

  $display("tb: cycle %0d enable %s", cycle, what);
  if (irq) begin
    u_apb.read(REG_IRQ_STATUS, data);
    report_error($sformatf("%s: irq already high before the enable (IRQ_STATUS 0x%08h)", what, data));
  end
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_OP_TABLE_OK), $sformatf(
                   "STATUS.OP_TABLE_OK %s", what));

  // The enabling write may end in PSLVERR or not, the refusal is what counts
  u_apb.transfer(1'b1, REG_CTRL, 32'(init_level << 8) | 32'h1, '1, u_apb.default_prot, data, error,
                 completed);
  $display("tb: cycle %0d enabling write %s, pslverr %0d", cycle, completed ? "completed" : "cut",
           error);
  start = cycle;
  u_apb.read(REG_STATUS, data);
  if (data[STATUS_LOOP_STARTED]) begin
    report_error($sformatf("%s: enable accepted, STATUS 0x%08h", what, data));
    return;
  end
  wait_cycles(2);
  if (!irq) report_error($sformatf("%s: irq low after a refused enable", what));
  u_apb.read_check(REG_OP_TABLE_ERROR, 32'(1 << OP_TABLE_ERROR_BIT), 32'(1 << OP_TABLE_ERROR_BIT),
                   $sformatf("op-point table error status %s", what));
  u_apb.read_check(REG_CTRL, 32'h0, 32'(1 << CTRL_LOOP_EN), $sformatf("CTRL.LOOP_EN %s", what));

  // Nothing moves
  while (cycle < start + WATCH) @(negedge clk);
  if (u_checks.requests_since_reset != 0) begin
    report_error($sformatf(
                 "%s: %0d device requests after a refused enable", what, u_checks.requests_since_reset
                 ));
  end
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_LOOP_STARTED), $sformatf(
                   "STATUS.LOOP_STARTED %s", what));
  u_apb.read_check(REG_PERIOD_COUNT, 32'h0, '1, $sformatf("PERIOD_COUNT %s", what));

  // The error is held until cleared, and clearing it takes irq down
  u_apb.read_check(REG_OP_TABLE_ERROR, 32'(1 << OP_TABLE_ERROR_BIT), 32'(1 << OP_TABLE_ERROR_BIT),
                   $sformatf("op-point table error status held %s", what));
  u_apb.write(REG_OP_TABLE_ERROR, 32'(1 << OP_TABLE_ERROR_BIT));
  wait_cycles(3);
  if (irq) begin
    u_apb.read(REG_IRQ_STATUS, data);
    report_error($sformatf(
                 "%s: irq still high after the error bit was cleared (IRQ_STATUS 0x%08h)",
                 what,
                 data
                 ));
  end
endtask

// Reset, program all but the op-point table, and enable every interrupt that is not set already,
// so that irq shows the error whatever its bit
task automatic table_case_reset();
  logic [31:0] data;
  apply_reset();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  u_apb.read(REG_IRQ_STATUS, data);
  if (data != 0) $display("tb: cycle %0d IRQ_STATUS 0x%08h before the enable", cycle, data);
  u_apb.write(REG_IRQ_ENABLE, ~data);
  wait_cycles(3);
endtask

// Write the characterized table with one level's word replaced
task automatic write_table_with(int unsigned level, logic [31:0] word);
  for (int l = 0; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_OP_POINT + 16'(4 * l), (l == int'(level)) ? word : op_point_word(
                level_vmin(l), level_clk_code(l)));
  end
endtask

// Enables refused for a table not yet written, partly written, falling in clock code and
// falling in voltage, then accepted with a good table, which then locks
task automatic test_op_table_enable();
  localparam int unsigned FREQ_LEVEL = 7;
  localparam int unsigned VOLT_LEVEL = 9;
  logic [31:0] data;

  set_equal_load(160);

  // Nothing written
  table_case_reset();
  check_refused_enable("before the table is written");

  // Every level but level 0, whose reset value would pass as monotonic
  table_case_reset();
  for (int l = 1; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_OP_POINT + 16'(4 * l), op_point_word(level_vmin(l), level_clk_code(l)));
  end
  check_refused_enable("with level 0 never written");

  // Every level written, with a falling clock code
  table_case_reset();
  write_table_with(FREQ_LEVEL, op_point_word(level_vmin(FREQ_LEVEL), level_clk_code(FREQ_LEVEL - 1
                                                                                     ) - 1));
  check_refused_enable($sformatf("with level %0d's clock code below level %0d's", FREQ_LEVEL,
                                 FREQ_LEVEL - 1));

  // A falling voltage code, then the table mended before an enable
  table_case_reset();
  write_table_with(VOLT_LEVEL, op_point_word(level_vmin(VOLT_LEVEL - 1) - 1, level_clk_code(
                   VOLT_LEVEL)));
  check_refused_enable($sformatf("with level %0d's voltage code below level %0d's", VOLT_LEVEL,
                                 VOLT_LEVEL - 1));

  // The table mended after a refusal: the loop starts and the table locks
  $display("tb: cycle %0d table mended after the refusal", cycle);
  program_op_table();
  load_bank(BANK_CHAR);
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_OP_TABLE_OK), 32'(1 << STATUS_OP_TABLE_OK),
                   "STATUS.OP_TABLE_OK with the characterized table");
  enable_loop();
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_LOOP_STARTED), 32'(1 << STATUS_LOOP_STARTED),
                   "STATUS.LOOP_STARTED with a good table");
  u_apb.read_check(REG_OP_TABLE_ERROR, 32'h0, 32'(1 << OP_TABLE_ERROR_BIT),
                   "op-point table error status after an accepted enable");
  wait_init_done(40000);
  if (u_checks.requests_since_reset == 0) report_error("no device request after the enable");
  u_apb.write(REG_OP_POINT + 16'(4 * VOLT_LEVEL), op_point_word(level_vmin(VOLT_LEVEL) + 1,
                                                                level_clk_code(VOLT_LEVEL)), 1'b1);
  u_apb.read_check(REG_OP_POINT + 16'(4 * VOLT_LEVEL), op_point_word(
                   level_vmin(VOLT_LEVEL), level_clk_code(VOLT_LEVEL)), '1,
                   "OP_POINT after a write to the locked table");
  u_apb.read(REG_PERIOD_COUNT, data);
  if (data == 0) report_error("no control period ran after the accepted enable");
  $display("tb: cycle %0d loop running, %0d periods, table locked", cycle, data);
endtask

// Wakes from power and clock gating before the first enable
task automatic test_wake_before_enable();
  localparam int unsigned WAKE_LEVEL = 3;
  logic [NUM_CORES-1:0] gated;
  logic [NUM_CORES-1:0] cores;
  longint unsigned when;
  longint unsigned limit;

  gated = one_core(1);
  cores = one_core(1) | one_core(2);
  set_equal_load(160);
  idle_bring_up();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_IDLE_FAULT));

  // Core 1 power-gated, core 2 clock-gated, both woken with the loop never enabled
  power_gate(gated);
  clock_gate(one_core(2));
  pulse_wake(cores, when);
  limit = ramp_bound() + IDLE_POWER_WAKE + 200;
  $display("tb: cycle %0d cores 1 and 2 woken before the first enable, limit %0d cycles", when,
           limit);
  wait_idle_all(cores, msk_tb_idle_pkg::ST_ACTIVE, limit, "wake before the first enable");
  wait_cycles(2);
  if ((core_clk_en & cores) != cores) begin
    report_error($sformatf("clock enables 0x%0h after the wakes, expected 0x%0h",
                           core_clk_en & cores, cores));
  end
  $display("tb: cycle %0d clocks of cores 1 and 2 on %0d and %0d cycles after the wake", cycle,
           u_idle.clock_on_cycle[1] - when, u_idle.clock_on_cycle[2] - when);
  if (u_checks.requests_since_reset != 0) begin
    report_error($sformatf("%0d device requests with the loop never enabled",
                           u_checks.requests_since_reset));
  end
  check_idle_faults('0, "after the wakes before the first enable");
  check_idle_word(1, IDLE_ACTIVE, 1'b1, WAKE_LEVEL, "core 1 after its wake");

  // The loop then starts with the woken cores
  idle_enable_loop();
  wait_periods(4);
  check_idle_faults('0, "after the first enable");
  check_transitions("wake_before_enable");
endtask

// A power wake cut by a reset of the block alone, with the loop left off after it
task automatic test_wake_warm_loop_off();
  localparam int unsigned WAKE_LEVEL = 3;
  localparam int unsigned LIMIT = 2000;
  logic [NUM_CORES-1:0] cores;
  longint unsigned when;
  longint unsigned start;
  longint unsigned restores[NUM_CORES];

  cores = one_core(1) | one_core(2);
  set_equal_load(160);
  idle_bring_up();
  idle_enable_loop();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  power_gate(cores);
  wait_cycles(200);
  for (int c = 0; c < core_count; c++) restores[c] = u_idle_dev.restores[c];

  // Wake charged at the wake level, then reset once core 1 has power good
  pulse_wake(cores, when);
  start = cycle;
  while (!(pwr_sw_on[1] && pwr_good[1] && core_iso[1]) && cycle - start < ramp_bound() + 400) begin
    @(negedge clk);
  end
  if (!(pwr_sw_on[1] && pwr_good[1] && core_iso[1])) begin
    report_error("core 1 never reached power good in its wake");
    return;
  end
  $display("tb: cycle %0d core 1 powered in its wake (charged at %0d), core 2 in %s", cycle,
           u_idle.charged[1], u_idle.state[2].name());
  warm_reset(8, "power wake with the loop on");
  after_warm_reset();

  // The wake completes with the loop left off
  start = cycle;
  wait_idle_all(cores, msk_tb_idle_pkg::ST_ACTIVE, LIMIT, "wake after a reset of the block alone");
  wait_cycles(2);
  if ((core_clk_en & cores) != cores) begin
    report_error($sformatf(
                 "clock enables 0x%0h %0d cycles after the reset with the loop off, expected 0x%0h",
                 core_clk_en & cores,
                 cycle - start,
                 cores
                 ));
  end else begin
    $display("tb: cycle %0d clocks on %0d and %0d cycles after the reset, loop off", cycle,
             u_idle.clock_on_cycle[1] - start, u_idle.clock_on_cycle[2] - start);
  end
  for (int c = 1; c < 3; c++) begin
    if (u_idle_dev.restores[c] != restores[c] + 1)
      report_error($sformatf("core %0d woke without exactly one restore", c));
  end
  if (u_checks.requests_since_reset != 0) begin
    report_error($sformatf("%0d device requests with the loop left off",
                           u_checks.requests_since_reset));
  end
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_LOOP_STARTED), "STATUS.LOOP_STARTED");
  check_idle_faults('0, "after the wake");
  check_idle_word(1, IDLE_ACTIVE, 1'b1, 0, "core 1 after its wake");
  check_idle_word(2, IDLE_ACTIVE, 1'b1, 0, "core 2 after its wake");
  check_transitions("wake_warm_loop_off");
endtask

// A clock generator that never answers the request that a wake waits for
task automatic test_wake_clock_noack();
  localparam int unsigned CORE = 1;
  localparam int unsigned WAKE_LEVEL = 2;
  localparam int unsigned TIMEOUT = 200;
  logic [31:0] data;
  longint unsigned start;
  longint unsigned request;
  longint unsigned when;
  longint unsigned seen;
  longint unsigned cleared;
  int unsigned level;
  bit clock_on;

  set_equal_load(200);
  idle_bring_up();
  idle_enable_loop();
  wait_periods(4);
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  u_apb.write(REG_IDLE_TIMEOUT, TIMEOUT);
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_IDLE_FAULT));
  level = u_clkgen.level[CORE];
  $display("tb: cycle %0d core %0d at level %0d, wake level %0d, idle timeout %0d", cycle, CORE,
           level, WAKE_LEVEL, TIMEOUT);
  if (level <= WAKE_LEVEL) report_error($sformatf("core %0d not above the wake level", CORE));

  // Silence the clock generator once its channel is idle, then gate the core
  while (clkgen_req[CORE] || clkgen_ack[CORE]) @(negedge clk);
  u_clkgen.mode[CORE] = DEV_NEVER_ACK;
  raise_idle(one_core(CORE));
  start = cycle;
  while (!clkgen_req[CORE] && cycle - start < 400) @(negedge clk);
  if (!clkgen_req[CORE]) begin
    report_error($sformatf("core %0d: no clock request after it was gated", CORE));
    return;
  end
  request = cycle;

  // Wake while the request waits, so the wake is charged at the wake level. The checker's model
  // has no timeout for this wait, so it stops following the core here.
  pulse_wake(one_core(CORE), when);
  idle_req[CORE] = 1'b0;
  u_idle.lost[CORE] = 1'b1;
  $display("tb: cycle %0d core %0d asked for level %0d, woken at %0d", request, CORE,
           clk_code_level(clkgen_code[CORE*CLK_CODE_W+:CLK_CODE_W]), when);

  // The wait times out with a held fault and irq, and the clock stays off
  seen = 0;
  clock_on = 1'b0;
  while (seen == 0 && cycle < when + ramp_bound() + TIMEOUT + RESTART_FAULT_SLACK) begin
    u_apb.read(REG_IDLE_FAULT + 16'(4 * (CORE / 32)), data);
    if (data[CORE%32]) seen = cycle;
    if (core_clk_en[CORE]) clock_on = 1'b1;
  end
  if (seen == 0) begin
    report_error($sformatf(
                 "core %0d: no idle fault %0d cycles after a wake whose clock request is never acknowledged",
                 CORE,
                 cycle - when
                 ));
  end else begin
    $display("tb: cycle %0d core %0d idle fault seen, %0d cycles after the wake", seen, CORE,
             seen - when);
    if (seen < request + TIMEOUT) begin
      report_error($sformatf(
                   "core %0d: idle fault %0d cycles after the clock request, before the %0d-cycle timeout",
                   CORE,
                   seen - request,
                   TIMEOUT
                   ));
    end
    wait_cycles(4);
    if (!irq) report_error("irq low with IDLE_FAULT enabled and set");
    u_apb.read_check(REG_IRQ_STATUS, 32'(1 << IRQ_IDLE_FAULT), 32'(1 << IRQ_IDLE_FAULT),
                     "IRQ_STATUS.IDLE_FAULT after the wait timed out");
    u_apb.read_check(core_reg(CORE, CORE_IDLE), 32'h100, 32'h100, "CORE_IDLE.FAULT");
  end

  // Held while the clock channel is mended and cleared
  repeat (TIMEOUT + 2 * SEQ_CLK_TIMEOUT) begin
    @(negedge clk);
    if (core_clk_en[CORE]) clock_on = 1'b1;
  end
  if (clock_on) report_error($sformatf("core %0d clock enabled above its charged level", CORE));
  u_clkgen.mode[CORE] = DEV_NORMAL;
  while (clkgen_req[CORE]) @(negedge clk);
  u_apb.write(REG_CLK_TIMEOUT + 16'(4 * (CORE / 32)), 32'(1 << (CORE % 32)));
  u_apb.write(REG_CLK_STRAY + 16'(4 * (CORE / 32)), 32'(1 << (CORE % 32)));
  wait_cycles(CLKGEN_RELOCK + 100);
  u_apb.read_check(REG_IDLE_FAULT + 16'(4 * (CORE / 32)), 32'(1 << (CORE % 32)),
                   32'(1 << (CORE % 32)), "IDLE_FAULT held after the clock channel recovered");

  // Cleared, the core comes back
  u_apb.write(REG_IDLE_FAULT + 16'(4 * (CORE / 32)), 32'(1 << (CORE % 32)));
  cleared = cycle;
  pulse_wake(one_core(CORE), when);
  while (!core_clk_en[CORE] && cycle - cleared < ramp_bound() + IDLE_POWER_WAKE + 400) begin
    @(negedge clk);
  end
  if (!core_clk_en[CORE]) begin
    report_error($sformatf("core %0d clock still off %0d cycles after the fault was cleared", CORE,
                           cycle - cleared));
  end else begin
    $display("tb: cycle %0d core %0d clock on, %0d cycles after the clear, generator at level %0d",
             cycle, CORE, cycle - cleared, u_clkgen.level[CORE]);
  end
  u_apb.read_check(REG_IDLE_FAULT + 16'(4 * (CORE / 32)), 32'h0, 32'(1 << (CORE % 32)),
                   "IDLE_FAULT after the clear");
endtask

// CORE_DROOP.CAP and RAIL_VFORCE from the first cycle after a power-on reset to the first
// acknowledge of each rail
task automatic test_reset_reads();
  localparam int unsigned LATENCY = 250;
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  int unsigned checked[NUM_RAILS];
  int unsigned pending[NUM_RAILS];
  bit open;
  longint unsigned released;

  set_equal_load(160);
  for (int r = 0; r < NUM_RAILS; r++) u_vreg.ack_latency[r] = LATENCY;
  apply_reset();
  released = cycle;

  // Every droop cap and voltage in force in the first reads
  addrs = new[NUM_CORES + NUM_RAILS];
  for (int c = 0; c < core_count; c++) addrs[c] = core_reg(c, CORE_DROOP);
  for (int r = 0; r < NUM_RAILS; r++) addrs[NUM_CORES+r] = rail_reg(r, RAIL_VFORCE);
  u_apb.read_burst(addrs, words, sampled);
  for (int c = 0; c < core_count; c++) begin
    if (words[c][3:0] != 4'hF) begin
      report_error($sformatf(
                   "CORE_DROOP[%0d].CAP reads %0d in cycle %0d after a power-on reset, expected 15",
                   c,
                   words[c][3:0],
                   sampled[c] - sampled[0]
                   ));
    end
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (words[NUM_CORES+r][15:0] != RESTART_TOP_VFORCE) begin
      report_error($sformatf(
                   "RAIL_VFORCE[%0d] reads %0d after reset, expected %0d",
                   r,
                   words[NUM_CORES+r][15:0],
                   RESTART_TOP_VFORCE
                   ));
    end
  end
  $display("tb: cycle %0d droop caps and voltages in force read from the first cycle after reset",
           cycle);

  // Enable with regulators slow to acknowledge, and read each voltage in force until its rail's
  // first acknowledge
  program_op_table();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  enable_loop();
  addrs = new[NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) begin
    addrs[r] = rail_reg(r, RAIL_VFORCE);
    checked[r] = 0;
    pending[r] = 0;
  end
  do begin
    u_apb.read_burst(addrs, words, sampled);
    open = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vreg_acked[r] && vreg_first_ack[r] <= sampled[r] + 3) continue;
      open = 1'b1;
      checked[r]++;
      if (vreg_asked[r] && vreg_first_request[r] < sampled[r]) pending[r]++;
      if (words[r][15:0] < RESTART_TOP_VFORCE) begin
        report_error($sformatf(
                     "RAIL_VFORCE[%0d] reads %0d in cycle %0d, before the rail's first acknowledge, below %0d",
                     r,
                     words[r][15:0],
                     sampled[r],
                     RESTART_TOP_VFORCE
                     ));
      end
    end
  end while (open && error_count < 10 && cycle < released + 40000);
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: rail %0d: %0d reads before its first acknowledge, %0d of them with its request raised",
             r, checked[r], pending[r]);
    if (pending[r] == 0) report_error($sformatf("rail %0d: no read between request and acknowledge", r));
  end
  for (int r = 0; r < NUM_RAILS; r++) u_vreg.ack_latency[r] = VREG_ACK_LATENCY;
  wait_init_done(60000);
  for (int c = 0; c < core_count; c++) begin
    u_apb.read_check(core_reg(c, CORE_DROOP), 32'hF, 32'hF, "CORE_DROOP.CAP after the initialization");
  end
endtask

// Run a test of this file, telling whether the name is one of them
task automatic run_restart_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "restart_late_ack": test_restart_late_ack();
    "restart_stuck_ack": test_restart_stuck_ack();
    "op_table_enable": test_op_table_enable();
    "wake_before_enable": test_wake_before_enable();
    "wake_warm_loop_off": test_wake_warm_loop_off();
    "wake_clock_noack": test_wake_clock_noack();
    "reset_reads": test_reset_reads();
    default: known = 1'b0;
  endcase
endtask
