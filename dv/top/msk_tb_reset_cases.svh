// Reset of the block under traffic

// Register offsets of this file
localparam logic [15:0] REG_RESET_IDLE_WAKE = 16'h0B04;
localparam logic [15:0] REG_RESET_IDLE_FAULT = 16'h0090;
localparam logic [15:0] REG_RESET_RAMP_CONCURRENT = 16'h0A80;
localparam logic [15:0] REG_RESET_RAMP_TIME = 16'h0A8C;
localparam int unsigned RESET_CORE_IDLE = 32'h804;
localparam int unsigned RESET_RAMP_STATE = 32'h10C;

// Cycles of the reset pulse, long enough for a stray acknowledge to rise and fall inside it
localparam int unsigned RESET_TRAFFIC_CYCLES = 12;

// Acknowledges seen low on every channel since the last reset
bit ack_rule_watch = 1'b0;
logic [NUM_RAILS-1:0] vreg_ack_low_seen;
logic [NUM_CORES-1:0] clkgen_ack_low_seen;
int unsigned ack_rule_errors = 0;

// Data of the transfer that the reset cuts
logic [31:0] reset_cut_data;

// Check that no channel raises a request before its acknowledge was seen low
always @(posedge clk) begin
  if (!rst_n) begin
    vreg_ack_low_seen   <= '0;
    clkgen_ack_low_seen <= '0;
  end else begin
    if (ack_rule_watch && ((vreg_req & ~vreg_ack_low_seen) != '0 ||
                           (clkgen_req & ~clkgen_ack_low_seen) != '0)) begin
      ack_rule_errors++;
      if (ack_rule_errors <= 10) begin
        report_error($sformatf(
                     "reset: request before its acknowledge was seen low (vreg_req %h clkgen_req %h)",
                     vreg_req & ~vreg_ack_low_seen,
                     clkgen_req & ~clkgen_ack_low_seen
                     ));
      end
    end
    vreg_ack_low_seen   <= vreg_ack_low_seen | ~vreg_ack;
    clkgen_ack_low_seen <= clkgen_ack_low_seen | ~clkgen_ack;
  end
end

// Find a reset cycle inside an allocation and inside an estimate's commit work
function automatic longint unsigned busy_reset_cycle(longint unsigned earliest);
  longint unsigned offset;
  longint unsigned result;
  longint unsigned k;
  longint unsigned phase;
  offset = cycle - since_reset;
  k = (earliest - period_start) / PERIOD_CYCLES + 1;
  repeat (64) begin
    result = period_cycle(k) + NUM_SCOPES + 10;
    for (longint unsigned t = result + 12; t <= result + 60; t++) begin
      phase = (t - offset) % WINDOW_CYCLES;
      if (phase >= 4 && phase + 8 <= COMMIT_DELAY) return t;
    end
    k++;
  end
  report_error("reset: no cycle found inside both an allocation and a commit");
  return earliest;
endfunction

// Compare one port vector with its reset rule
function automatic void check_reset_port(string name, logic [NUM_CORES-1:0] seen,
                                         logic [NUM_CORES-1:0] expected, int unsigned step);
  if (seen != expected) begin
    report_error($sformatf(
                 "reset cycle %0d: %s is 0x%0h, expected 0x%0h", step, name, seen, expected));
  end
endfunction

// Reset the block alone while every unit is busy
task automatic test_reset_traffic();
  localparam int unsigned SLOT_TIME = 4000;
  localparam int unsigned STEP = 32'h1000;
  logic [NUM_CORES-1:0] gated;
  logic [NUM_CORES-1:0] woken;
  logic [NUM_CORES-1:0] running;
  logic [NUM_CORES-1:0] powered_at_reset;
  logic [31:0] data;
  logic [31:0] period_count;
  logic [31:0] window_count;
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  longint unsigned reset_cycle;
  longint unsigned wake_cycle;
  longint unsigned release_cycle;
  longint unsigned aborted_before;
  longint unsigned transfers_before;
  longint unsigned offset;
  int unsigned waiting_cores;
  longint unsigned expected_periods;
  longint unsigned expected_windows;
  bit busy_vreg;

  gated = '0;
  woken = '0;
  for (int c = 1; c < 4; c++) gated[c] = 1'b1;
  for (int c = 4; c < 8; c++) woken[c] = 1'b1;

  // Run the loop with every core busy
  set_equal_load(200);
  idle_bring_up();
  load_bank(BANK_CHAR);
  idle_enable_loop();
  measure_full_power();
  u_apb.write(REG_SEQ_VREG_TIMEOUT, 32'hFFFF);
  u_checks.vreg_timeout = 32'hFFFF;
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_1FFF);
  u_apb.write(REG_CAP_THERM_LIMIT, 32'h3F0);
  u_apb.write(REG_RESET_IDLE_WAKE, 32'h4);

  // Gate cores 1 to 7 and let one wake hold the only ramp slot
  power_gate(gated | woken);
  program_ramp(1, SLOT_TIME, 32'h7FF_FFFF, 32'hFF_FFFF, STEP);
  u_idle.grant_limit = 8 * SLOT_TIME;
  reset_cycle = busy_reset_cycle(cycle + 1600);
  offset = cycle - since_reset;
  $display("tb: cycle %0d reset planned at cycle %0d, window phase %0d, period offset %0d", cycle,
           reset_cycle, (reset_cycle - offset) % WINDOW_CYCLES,
           (reset_cycle - period_start) % PERIOD_CYCLES);

  // Stop every regulator answering and cut the cap, so that a voltage decrease waits
  for (int r = 0; r < NUM_RAILS; r++) u_vreg.mode[r] = DEV_NEVER_ACK;
  u_apb.write(REG_CAP_PKG_MAX, watts_code(0.3 * full_watts));
  set_pkg_cap(0.3 * full_watts);

  // Wake cores 4 to 7 together, so that three wait for the slot
  while (cycle + 400 < reset_cycle) @(negedge clk);
  pulse_wake(woken, wake_cycle);
  $display("tb: cycle %0d cores 4 to 7 woken", wake_cycle);

  // Show every busy unit before the reset
  busy_vreg = 1'b0;
  while (cycle + 120 < reset_cycle) begin
    @(negedge clk);
    if ((vreg_req & ~vreg_ack) != '0) busy_vreg = 1'b1;
  end
  addrs = new[6];
  addrs[0] = rail_reg(0, RESET_RAMP_STATE);
  addrs[1] = core_reg(4, RESET_CORE_IDLE);
  addrs[2] = core_reg(5, RESET_CORE_IDLE);
  addrs[3] = REG_PERIOD_COUNT;
  addrs[4] = REG_WINDOW_COUNT;
  addrs[5] = REG_PKG_GRANT;
  u_apb.read_burst(addrs, words, sampled);
  waiting_cores = words[0][4:0];
  period_count  = words[3];
  window_count  = words[4];
  $display(
      "tb: cycle %0d before reset: RAMP_STATE[0] 0x%08h, CORE_IDLE[4] 0x%08h, CORE_IDLE[5] 0x%08h, PERIOD_COUNT %0d, WINDOW_COUNT %0d, PKG_GRANT 0x%08h, vreg_req %b",
      cycle, words[0], words[1], words[2], period_count, window_count, words[5], vreg_req);
  if (waiting_cores == 0) report_error("reset: no ramp request waits before the reset");
  if (!words[2][5] || !words[2][12]) begin
    report_error($sformatf(
                 "reset: core 5 is not waiting for its wake grant (CORE_IDLE 0x%08h)", words[2]));
  end
  if (!words[1][5]) begin
    report_error($sformatf(
                 "reset: core 4 is not waking before the reset (CORE_IDLE 0x%08h)", words[1]));
  end
  if (period_count == 0 || words[5] == 0) report_error("reset: the loop is not running");

  // The counters place the periods and windows where the reset plan expects them
  expected_periods = (sampled[3] - 1 - period_start) / PERIOD_CYCLES + 1;
  expected_windows = (sampled[4] - 1 - offset) / WINDOW_CYCLES;
  if (period_count + 1 < expected_periods || period_count > expected_periods + 1) begin
    report_error($sformatf("reset: PERIOD_COUNT %0d, expected %0d", period_count, expected_periods
                 ));
  end
  if (window_count + 1 < expected_windows || window_count > expected_windows + 1) begin
    report_error($sformatf("reset: WINDOW_COUNT %0d, expected %0d", window_count, expected_windows
                 ));
  end
  if (!busy_vreg) report_error("reset: no regulator request waited for its acknowledge");

  // Start an observation read that the reset will cut
  while (cycle + 2 < reset_cycle) @(negedge clk);
  if ((vreg_req & ~vreg_ack) == '0) report_error("reset: no regulator request is waiting");
  aborted_before = u_apb.aborted;
  fork
    u_apb.read(core_reg(5, RESET_CORE_IDLE), reset_cut_data);
  join_none
  @(negedge clk);
  @(negedge clk);
  if (!(psel && penable && !pready)) report_error("reset: no APB transfer in its wait states");
  $display(
      "tb: cycle %0d reset with vreg_req %b, window phase %0d, %0d cycles after the capping result",
      cycle, vreg_req, (cycle - offset) % WINDOW_CYCLES,
      (cycle - period_start) % PERIOD_CYCLES - (NUM_SCOPES + 10));
  rst_n   = 1'b0;
  running = ~(gated | woken);

  // Hold the reset and check every output in it
  for (int step = 0; step < int'(RESET_TRAFFIC_CYCLES); step++) begin
    @(negedge clk);
    #1;
    if (step == 2) for (int r = 0; r < NUM_RAILS; r++) u_vreg.mode[r] = DEV_STRAY_ACK;
    if (pready) report_error($sformatf("reset cycle %0d: pready high", step));
    if (vreg_req != '0) report_error($sformatf("reset cycle %0d: vreg_req %b", step, vreg_req));
    if (irq) report_error($sformatf("reset cycle %0d: irq high", step));
    if (crit_shutdown) report_error($sformatf("reset cycle %0d: crit_shutdown high", step));
    check_reset_port("clkgen_req", clkgen_req, '0, step);
    check_reset_port("ret_save", ret_save, '0, step);
    check_reset_port("ret_restore", ret_restore, '0, step);
    check_reset_port("clk_stretch", clk_stretch, '0, step);
    check_reset_port("issue_throttle", issue_throttle, '0, step);
    check_reset_port("pwr_sw_on", pwr_sw_on, pwr_good, step);
    check_reset_port("core_clk_en", core_clk_en, pwr_good, step);
    check_reset_port("core_iso", core_iso, ~pwr_good, step);
    check_reset_port("core_clk_en of the running cores", core_clk_en & running, running, step);
    check_reset_port("pwr_sw_on of the gated cores", pwr_sw_on & gated, '0, step);
  end
  powered_at_reset = pwr_good;
  if (u_apb.aborted != aborted_before + 1) report_error("reset: the cut transfer was not dropped");
  if (vreg_ack != '0) report_error($sformatf("reset: stray acknowledge still high %b", vreg_ack));

  // Release, then write and read in the first cycles after the reset
  @(negedge clk);
  ack_rule_watch = 1'b1;
  u_apb.max_gap = 0;
  transfers_before = u_apb.transfers;
  rst_n = 1'b1;
  release_cycle = cycle;
  u_apb.write(REG_CAP_PKG_GAIN, 32'h0012_0034);
  u_apb.read_check(REG_CAP_PKG_GAIN, 32'h0012_0034, '1, "CAP_PKG_GAIN written after reset");
  if (u_apb.transfers != transfers_before + 2) begin
    report_error("reset: the first transfers after the reset did not complete");
  end
  $display("tb: cycle %0d reset released, write and read done %0d cycles later", release_cycle,
           cycle - release_cycle);
  u_apb.max_gap = 2;
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  u_checks.vreg_timeout = SEQ_VREG_TIMEOUT;
  for (int r = 0; r < NUM_RAILS; r++) u_vreg.mode[r] = DEV_NORMAL;

  // Register reset values
  u_apb.read_check(REG_ID, 32'h4D53_0100, '1, "ID after reset");
  u_apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after reset");
  u_apb.read_check(REG_STATUS, 32'h0, 32'h7, "STATUS after reset");
  u_apb.read_check(REG_TABLE_CTRL, 32'h0, 32'h301, "TABLE_CTRL after reset");
  u_apb.read_check(REG_PERIOD_COUNT, 32'h0, '1, "PERIOD_COUNT after reset");
  u_apb.read_check(REG_PKG_GRANT, 32'h0, '1, "PKG_GRANT after reset");
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after reset");
  u_apb.read_check(REG_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE after reset");
  u_apb.read_check(REG_VREG_FAULT, 32'h0, '1, "VREG_FAULT after a stray acknowledge in reset");
  u_apb.read_check(REG_CAP_PKG_LIMIT, 32'h3FFF_FFFF, '1, "CAP_PKG_LIMIT after reset");
  u_apb.read_check(REG_CAP_PKG_MAX, 32'h3FFF_FFFF, '1, "CAP_PKG_MAX after reset");
  u_apb.read_check(REG_CAP_THERM_LIMIT, 32'h3FF, '1, "CAP_THERM_LIMIT after reset");
  u_apb.read_check(REG_SEQ_VREG_TIMEOUT, 32'h1000, '1, "SEQ_VREG_TIMEOUT after reset");
  u_apb.read_check(REG_THERM_TRIP, 32'h3FF, '1, "THERM_TRIP after reset");
  u_apb.read_check(REG_RESET_IDLE_WAKE, 32'h0, '1, "IDLE_WAKE after reset");
  u_apb.read_check(REG_RESET_IDLE_FAULT, 32'h0, '1, "IDLE_FAULT after reset");
  u_apb.read_check(REG_RESET_RAMP_CONCURRENT, 32'h1, '1, "RAMP_CONCURRENT after reset");
  u_apb.read_check(REG_RESET_RAMP_TIME, 32'hFFFF, '1, "RAMP_TIME after reset");
  u_apb.read_check(rail_reg(0, RESET_RAMP_STATE), 32'h0, '1, "RAMP_STATE[0] after reset");
  u_apb.read_check(REG_OP_POINT + 16'(4 * (NUM_LEVELS - 1)), 32'h0, '1, "OP_POINT[15] after reset");
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.read_check(core_reg(c, CORE_DROOP), 32'hF, 32'hF, $sformatf(
                     "CORE_DROOP[%0d].CAP after reset", c));
  end

  // Idle state of the running, woken and gated cores
  check_idle_word(0, IDLE_ACTIVE, 1'b1, 15, "running core after reset");
  for (int c = 1; c < 8; c++) begin
    if (powered_at_reset[c]) check_idle_word(c, IDLE_ACTIVE, 1'b1, 15, "woken core after reset");
    else check_idle_word(c, IDLE_POWER_GATED, 1'b0, 0, "gated core after reset");
  end
  $display("tb: cores powered at the reset 0x%0h", powered_at_reset);

  // The loop stays disabled and no request rises
  repeat (3 * PERIOD_CYCLES) begin
    @(negedge clk);
    if ((pwr_sw_on & ~powered_at_reset) != '0) begin
      report_error(
          $sformatf(
          "reset: a gated core powered without a wake: 0x%0h", pwr_sw_on & ~powered_at_reset));
    end
    if ((core_clk_en & powered_at_reset) != powered_at_reset) begin
      report_error("reset: a running core stopped after the reset");
    end
  end
  if (u_checks.requests_since_reset != 0) begin
    report_error($sformatf(
                 "reset: %0d requests raised with the loop disabled", u_checks.requests_since_reset
                 ));
  end
  u_apb.read_check(REG_PERIOD_COUNT, 32'h0, '1, "PERIOD_COUNT with the loop disabled");
  u_apb.read_check(REG_CTRL, 32'h0, 32'h1, "CTRL.LOOP_EN with the loop disabled");

  // Wake the gated cores before the loop starts, charged at the ceiling
  open_ramp_after_reset();
  u_idle.grant_limit = ramp_bound();
  pulse_wake(~powered_at_reset & (gated | woken), wake_cycle);
  wait_idle_all(gated | woken, msk_tb_idle_pkg::ST_ACTIVE, ramp_bound() + 400,
                "wake after the reset");

  // Start the loop again
  clear_device_faults();
  program_op_table();
  program_defaults(0.6 * full_watts);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  enable_loop();
  wait_init_done(40000);
  u_idle.init_done = 1'b1;
  wait_periods(4);
  $display("tb: %0d request rises after the reset, %0d raised before an acknowledge low",
           u_checks.requests_since_reset, ack_rule_errors);
  if (u_checks.requests_since_reset == 0) report_error("reset: no request after the restart");
  ack_rule_watch = 1'b0;
endtask

// Slots held busy by a reset of the block alone, and their first free cycle after reset
localparam int unsigned RESET_HOLD_CYCLES = 32'hFFFF;

// Ramped steps as they happen at the ports: switch closures, clock enables and throttle falls
longint unsigned closure_cycle[$];
int unsigned closure_core[$];
logic [NUM_CORES-1:0] switch_before;
logic [NUM_CORES-1:0] clock_before;
logic [NUM_CORES-1:0] throttle_before;

initial begin
  switch_before   = '0;
  clock_before    = '0;
  throttle_before = '0;
end

always @(posedge clk) begin
  for (int c = 0; c < core_count; c++) begin
    if ((pwr_sw_on[c] && !switch_before[c]) || (core_clk_en[c] && !clock_before[c]) ||
        (!issue_throttle[c] && throttle_before[c])) begin
      closure_cycle.push_back(cycle);
      closure_core.push_back(c);
    end
  end
  switch_before   <= pwr_sw_on;
  clock_before    <= core_clk_en;
  throttle_before <= issue_throttle;
end

// Write only the bucket, the refill and the steps, leaving the slots and the hold as they are
task automatic program_ramp_steps(int unsigned size, int unsigned rate, int unsigned step_per_level);
  u_apb.write(REG_RAMP_BUCKET, 32'(size));
  u_apb.write(REG_RAMP_REFILL, 32'(rate));
  for (int l = 0; l < NUM_LEVELS; l++) begin
    u_apb.write(REG_RAMP_STEP + 16'(4 * l), 32'(l * step_per_level));
    ramp_steps[l] = l * step_per_level;
  end
  ramp_size = size;
  ramp_rate = rate;
  $display("tb: cycle %0d ramp steps 0x%0h per level, bucket 0x%0h, refill 0x%0h, slots and hold kept",
           cycle, step_per_level, size, rate);
endtask

// Reset of the block alone during a mass wake and a droop release on every rail
task automatic test_reset_ramp();
  localparam int unsigned SLOT_TIME = 200;
  localparam int unsigned STEP = 32'h1000;
  localparam int unsigned RATE = 32'h400;
  localparam int unsigned BUCKET = 32'h10_0000;
  localparam int unsigned RELEASE = 50;
  localparam int unsigned OBSERVE = 4000;
  logic [NUM_CORES-1:0] gated;
  logic [NUM_CORES-1:0] throttled;
  logic [NUM_CORES-1:0] still_throttled;
  logic [NUM_CORES-1:0] still_gated;
  logic [NUM_CORES-1:0] waiting_cores;
  logic [NUM_CORES-1:0] ramped;
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  logic [31:0] data;
  longint unsigned when;
  longint unsigned release_cycle;
  longint unsigned free_from;
  longint unsigned first_event[NUM_RAILS];
  int unsigned events[NUM_RAILS];
  int unsigned pending[NUM_RAILS];
  longint unsigned restores[NUM_CORES];
  longint unsigned transfers_before;
  longint signed token_error;
  int unsigned n;

  gated = '0;
  throttled = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    for (int c = 1; c < 6; c++) gated[8*r+c] = 1'b1;
    throttled[8*r+6] = 1'b1;
    throttled[8*r+7] = 1'b1;
  end
  set_equal_load(160);
  idle_bring_up();
  power_gate(gated);
  for (int c = 0; c < core_count; c++) restores[c] = u_idle_dev.restores[c];

  // Throttle two cores of every rail, with no escalation
  program_droop(6, 4, 9, 7, 16'hFFFF, RELEASE);
  for (int c = 0; c < core_count; c++) if (throttled[c]) u_rail.set_override(c, 1'b1, 10);
  wait_cycles(20);
  if ((issue_throttle & throttled) != throttled) report_error("cores not throttled at code 10");

  // One slot of 200 cycles spreads the wakes and the releases
  program_ramp(1, SLOT_TIME, 32'h7FF_FFFF, 32'hFF_FFFF, STEP);
  u_idle.grant_limit  = 16 * ramp_bound();
  u_droop.grant_limit = 16 * ramp_bound();
  for (int c = 0; c < core_count; c++) if (throttled[c]) u_rail.set_override(c, 1'b1, 0);
  pulse_wake(gated, when);
  $display("tb: cycle %0d cores 0x%0h woken, cores 0x%0h quiet", when, gated, throttled);

  // Reset once two of rail 0's requests have been granted, the first switch closure and the
  // clock of the core it woke, or a throttle release
  closure_cycle.delete();
  closure_core.delete();
  do begin
    @(negedge clk);
    n = 0;
    foreach (closure_core[i]) if (closure_core[i] < 8) n++;
  end while (n < 2 && cycle < when + 8 * SLOT_TIME);
  wait_cycles(SLOT_TIME / 2);
  still_gated = gated & ~pwr_sw_on;
  still_throttled = throttled & issue_throttle;
  $display("tb: cycle %0d %0d grants before the reset, cores 0x%0h still gated, 0x%0h throttled",
           cycle, closure_cycle.size(), still_gated, still_throttled);
  if (still_gated == '0 || still_throttled == '0) report_error("nothing left to ramp at the reset");
  waiting_cores = (gated & ~core_clk_en) | still_throttled;
  warm_reset(8, "mass wake and droop release");

  // Write and read in the first cycle after the reset, then the limiter's reset state
  release_cycle = cycle;
  u_apb.max_gap = 0;
  transfers_before = u_apb.transfers;
  u_apb.write(REG_CAP_PKG_GAIN, 32'h0012_0034);
  u_apb.read_check(REG_CAP_PKG_GAIN, 32'h0012_0034, '1, "CAP_PKG_GAIN written after reset");
  if (u_apb.transfers != transfers_before + 2) begin
    report_error("the first transfers after the reset did not complete");
  end
  u_apb.max_gap = 2;
  after_warm_reset();
  free_from = release_cycle + RESET_HOLD_CYCLES;
  u_idle.grant_limit  = 3 * RESET_HOLD_CYCLES;
  u_droop.grant_limit = 3 * RESET_HOLD_CYCLES;
  addrs = new[2 * NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) begin
    addrs[2*r]   = rail_reg(r, RAMP_STATE);
    addrs[2*r+1] = rail_reg(r, RAMP_TOKENS);
  end
  u_apb.read_burst(addrs, words, sampled);
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: cycle %0d RAMP_STATE[%0d] 0x%08h, RAMP_TOKENS[%0d] 0x%0h in cycle %0d", cycle, r,
             words[2*r], r, words[2*r+1], sampled[2*r+1]);
    if (words[2*r][11:8] != 15) begin
      report_error($sformatf(
                   "RAMP_STATE[%0d] shows %0d slots in use after the reset, expected 15",
                   r,
                   words[2*r][11:8]
                   ));
    end

    // An empty bucket refilled by one token a cycle from the first cycle after reset
    token_error = longint'(words[2*r+1]) - longint'(sampled[2*r+1] - release_cycle);
    if (token_error > 1 || token_error < -1) begin
      report_error($sformatf(
                   "RAMP_TOKENS[%0d] 0x%0h in cycle %0d, expected about %0d after an empty bucket",
                   r,
                   words[2*r+1],
                   sampled[2*r+1],
                   sampled[2*r+1] - release_cycle
                   ));
    end
  end
  u_apb.read_check(REG_RAMP_CONCURRENT, 32'h1, '1, "RAMP_CONCURRENT after reset");
  u_apb.read_check(REG_RAMP_TIME, 32'hFFFF, '1, "RAMP_TIME after reset");
  u_apb.read_check(REG_RAMP_REFILL, 32'h1, '1, "RAMP_REFILL after reset");
  u_apb.read_check(REG_RAMP_BUCKET, 32'h7FF_FFFF, '1, "RAMP_BUCKET after reset");
  u_apb.read_check(REG_RAMP_STEP, 32'h0F_FFFF, '1, "RAMP_STEP[0] after reset");
  u_apb.read_check(REG_RAMP_STEP + 16'(4 * TOP_LEVEL), 32'hFF_FFFF, '1, "RAMP_STEP[15] after reset");
  if ((issue_throttle & still_throttled) != still_throttled) begin
    report_error("a throttled core was released by the reset");
  end

  // Software sets small steps, a small bucket and a fast refill, the slots and the hold stay at
  // reset. The requests age while the slots are held, and an aged request waits for a full
  // bucket, which at the reset size would take 131,072 cycles to fill at this refill.
  program_droop(6, 4, 9, 7, 16'hFFFF, RELEASE);
  program_ramp_steps(BUCKET, RATE, STEP);
  u_apb.read(rail_reg(0, RAMP_STATE), data);
  if (data[4:0] == 0) report_error("no request waits after the reset");

  // Nothing ramps until the slots of the reset are free, then one ramp per rail
  closure_cycle.delete();
  closure_core.delete();
  while (cycle < free_from + 1 + RAMP_PIPE + OBSERVE) @(negedge clk);
  ramped = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    events[r] = 0;
    first_event[r] = 0;
    pending[r] = 0;
    for (int c = 8 * r; c < 8 * r + 8; c++) if (waiting_cores[c]) pending[r]++;
  end
  foreach (closure_cycle[i]) begin
    if (!(gated[closure_core[i]] || throttled[closure_core[i]])) continue;
    if (closure_cycle[i] <= free_from + RAMP_PIPE) begin
      report_error($sformatf(
                   "core %0d ramped in cycle %0d, before the slots of the reset free in cycle %0d",
                   closure_core[i],
                   closure_cycle[i],
                   free_from + 1
                   ));
    end
    if (events[closure_core[i]/8] == 0) first_event[closure_core[i]/8] = closure_cycle[i];

    // A power wake's switch closure and clock enable follow one grant
    if (!ramped[closure_core[i]]) events[closure_core[i]/8]++;
    ramped[closure_core[i]] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: rail %0d: %0d of %0d cores ramped in the %0d cycles after the slots free, first in cycle %0d",
             r, events[r], pending[r], OBSERVE, first_event[r]);
    if (pending[r] > 0 && events[r] != 1) begin
      report_error($sformatf(
                   "rail %0d: %0d cores ramped while one slot holds for %0d cycles, expected 1",
                   r,
                   events[r],
                   RESET_HOLD_CYCLES
                   ));
    end
  end

  // Open the limiter: the rest ramp, every woken core through one restore. The requests have
  // waited past any age, so each is granted on a full bucket, which must stay small.
  program_ramp(8, SLOT_TIME, BUCKET, RATE, STEP);
  wait_idle_all(gated, msk_tb_idle_pkg::ST_ACTIVE, RESET_HOLD_CYCLES + 40 * ramp_bound(),
                "wake after the reset");
  while ((issue_throttle & throttled) != '0 && cycle < free_from + 3 * RESET_HOLD_CYCLES) begin
    @(negedge clk);
  end
  if ((issue_throttle & throttled) != '0) report_error("throttle never released after the reset");
  for (int c = 0; c < core_count; c++) begin
    if (gated[c] && u_idle_dev.restores[c] != restores[c] + 1)
      report_error($sformatf("core %0d woke without exactly one restore", c));
  end
  $display("tb: cycle %0d every core woken and released", cycle);
  for (int c = 0; c < 8; c++) if (gated[c]) read_idle(c, data);
  u_droop.report("reset in a release");
  check_transitions("reset_ramp");
endtask

`include "msk_tb_crit_reset_cases.svh"
`include "msk_tb_restart_cases.svh"
`include "msk_tb_crit_warm_cases.svh"

// Run a test of this file, telling whether the name is one of them
task automatic run_reset_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "reset_traffic": test_reset_traffic();
    "reset_ramp": test_reset_ramp();
    "crit_reset": test_crit_reset();
    "crit_warm_reset": test_crit_warm_reset();
    "reset_first_read": test_reset_first_read();
    default: run_restart_test(name, known);
  endcase
endtask
