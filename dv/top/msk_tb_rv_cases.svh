// Review cases of the ramp limiter and the idle states

localparam int unsigned RAMP_AGE_RESET = 128;

// First cycle in which the ramp slots that the last reset of the block alone made busy are free
longint unsigned warm_slots_free = 0;

// Cycles left until those slots are free
function automatic longint unsigned hold_left();
  return (warm_slots_free > cycle) ? warm_slots_free - cycle : 0;
endfunction

// Estimate commit after each window close, from the estimator's schedule
localparam int unsigned COMMIT_CYCLES_TB = (NUM_CORES > 16) ? 152 : 48;

// Hold the block in a reset of its own and check that no switch closes and no clock starts
task automatic warm_reset(int unsigned cycles, string what);
  logic [NUM_CORES-1:0] switch_before;
  logic [NUM_CORES-1:0] clock_before;
  switch_before = pwr_sw_on;
  clock_before  = core_clk_en;
  $display("tb: cycle %0d reset of the block alone (%s)", cycle, what);
  warm_rst = 1'b1;
  rst_n = 1'b0;
  repeat (cycles) begin
    @(negedge clk);
    if ((pwr_sw_on & ~switch_before) != '0) begin
      report_error(
          $sformatf(
          "%s: power switch closed during the reset: 0x%0h", what, pwr_sw_on & ~switch_before));
    end
    if ((core_clk_en & ~clock_before) != '0) begin
      report_error($sformatf(
                   "%s: clock enabled during the reset: 0x%0h", what, core_clk_en & ~clock_before));
    end
    if ((ret_save | ret_restore) != '0)
      report_error($sformatf("%s: retention request in reset", what));
    switch_before = pwr_sw_on;
    clock_before  = core_clk_en;
  end
  rst_n = 1'b1;
  warm_rst = 1'b0;
  warm_slots_free = cycle + 32'hFFFF;
  $display("tb: reset released at cycle %0d", cycle);
endtask

// Forget the settings of the reset units and follow the reset values
function automatic void after_warm_reset();
  ramp_reset_values();
  u_idle.init_done   = 1'b0;
  u_idle.grant_limit = 32'h7FFF_FFFF;
endfunction

// Check the state field of a read made in the first cycle after reset
task automatic check_first_read(int unsigned core, idle_state_e state, string what);
  logic [31:0] data;
  read_idle(core, data);
  if (data[1:0] != state) begin
    report_error($sformatf(
                 "%s: CORE_IDLE[%0d] state %0d in the first cycle after reset, expected %0d",
                 what,
                 core,
                 data[1:0],
                 state
                 ));
  end
endtask

// No switch closes and no clock starts on a set of cores for a number of cycles
task automatic watch_still(logic [NUM_CORES-1:0] cores, int unsigned cycles, string what);
  logic [NUM_CORES-1:0] switch_before;
  logic [NUM_CORES-1:0] clock_before;
  switch_before = pwr_sw_on;
  clock_before  = core_clk_en;
  repeat (cycles) begin
    @(negedge clk);
    if ((pwr_sw_on & ~switch_before & cores) != '0) begin
      report_error(
          $sformatf(
          "%s: power switch closed without a wake: 0x%0h", what, pwr_sw_on & ~switch_before & cores
          ));
    end
    if ((core_clk_en & ~clock_before & cores) != '0) begin
      report_error(
          $sformatf(
          "%s: clock enabled without a wake: 0x%0h", what, core_clk_en & ~clock_before & cores));
    end
    switch_before = pwr_sw_on;
    clock_before  = core_clk_en;
  end
endtask

// Latency bound of the ramp chapter for every request, with the tests' copy of the settings
function automatic int unsigned ramp_request_bound(int unsigned age);
  longint unsigned slots;
  longint unsigned largest;
  longint unsigned refill_wait;
  longint unsigned fill;
  longint unsigned gap;
  longint unsigned extra;
  longint unsigned aged;
  longint unsigned first;
  slots   = (ramp_max == 0) ? 1 : ramp_max;
  largest = 0;
  for (int l = 0; l < NUM_LEVELS; l++) if (ramp_steps[l] > largest) largest = ramp_steps[l];
  if (ramp_size < largest) largest = ramp_size;
  refill_wait = (largest == 0) ? 0 : (largest + ramp_rate - 1) / ramp_rate;
  fill = (ramp_size == 0) ? 0 : (longint'(ramp_size) + ramp_rate - 1) / ramp_rate;
  gap = 2 + ((refill_wait > 1) ? refill_wait : 1);
  extra = (ramp_time + 3 > slots * gap) ? ramp_time + 3 - slots * gap : 0;
  aged = (age + 1 > 2) ? age + 1 : 2;
  first = (fill + 1 > ramp_time + 2) ? fill + 1 : ramp_time + 2;
  return int'(2 + aged + first + 23 * gap + (23 / slots) * extra);
endfunction

// Wake a set of cores and check that each woke once, through a restore if power-gated
task automatic wake_and_count(logic [NUM_CORES-1:0] cores, bit powered_off, string what);
  longint unsigned when;
  longint unsigned restores [NUM_CORES];
  longint unsigned power_ons[NUM_CORES];
  for (int c = 0; c < core_count; c++) begin
    restores[c]  = u_idle_dev.restores[c];
    power_ons[c] = u_idle_dev.power_ons[c];
  end
  pulse_wake(cores, when);
  wait_idle_all(cores, msk_tb_idle_pkg::ST_ACTIVE, hold_left() + 40 * ramp_bound() + 400, what);
  for (int c = 0; c < core_count; c++) begin
    if (!cores[c]) continue;
    if (powered_off && u_idle_dev.restores[c] != restores[c] + 1)
      report_error($sformatf("%s: core %0d woke without exactly one restore", what, c));
    if (u_idle_dev.power_ons[c] != power_ons[c] + (powered_off ? 1 : 0))
      report_error(
          $sformatf(
          "%s: core %0d powered up %0d times", what, c, u_idle_dev.power_ons[c] - power_ons[c]));
  end
endtask

// Reset of the block alone with cores in the middle of their power-down
task automatic test_rv_reset_entry();
  logic [NUM_CORES-1:0] early;
  logic [NUM_CORES-1:0] late;
  logic [NUM_CORES-1:0] gated;
  longint unsigned losses;
  longint unsigned start;

  early = '0;
  late  = '0;
  for (int c = 1; c < 4; c++) early[c] = 1'b1;
  for (int c = 4; c < 8; c++) late[c] = 1'b1;
  gated = early | late;
  set_equal_load(160);
  idle_bring_up();
  losses = u_idle_dev.losses;

  // Cores 1 to 3 reach the switch-off with power good still high, 4 to 7 are saving
  raise_idle(early);
  wait_cycles(5);
  raise_idle(late);
  start = cycle;
  while (!(!pwr_sw_on[1] && pwr_good[1]) && cycle - start < 3 * IDLE_GATE_LIMIT) @(negedge clk);
  if (pwr_sw_on[1] || !pwr_good[1]) report_error("core 1 never reached its switch-off");
  $display("tb: cycle %0d core 1 switched off with power good high, core 4 in %s", cycle,
           u_idle.state[4].name());
  warm_reset(8, "entry");

  // A read in the first cycle after reset sees the entry still running
  check_first_read(1, IDLE_TRANSITION, "entry");
  after_warm_reset();
  wait_idle_all(gated, msk_tb_idle_pkg::ST_POWER_GATED, 2 * IDLE_GATE_LIMIT, "entry after reset");
  idle_req = idle_req & ~gated;
  watch_still(gated, 200, "entry after reset");
  if (u_idle_dev.losses != losses) report_error("a core was switched off without its saved state");

  // Every core then wakes once, through a grant and a restore
  program_ramp(1, 20, 32'h7FF_FFFF, 32'hFF_FFFF, 32'h1000);
  u_apb.write(REG_RAMP_AGE, 32'(RAMP_AGE_RESET));
  u_idle.grant_limit = hold_left() + ramp_request_bound(RAMP_AGE_RESET);
  wake_and_count(gated, 1'b1, "wake after the entry reset");
  require(msk_tb_idle_pkg::ST_SWITCH_OFF, msk_tb_idle_pkg::ST_POWER_GATED);
  require(msk_tb_idle_pkg::ST_SAVE, msk_tb_idle_pkg::ST_ISO_ON);
  check_transitions("rv_reset_entry");
endtask

// Reset of the block alone with a core between power good and its restore
task automatic test_rv_reset_wake();
  logic [NUM_CORES-1:0] gated;
  longint unsigned when;
  longint unsigned start;
  longint unsigned restores[NUM_CORES];

  gated = '0;
  for (int c = 1; c < 8; c++) gated[c] = 1'b1;
  set_equal_load(160);
  idle_bring_up();
  power_gate(gated);
  wait_cycles(50);

  // One slot of 40 cycles spreads the wakes, so the reset finds every stage of a wake
  program_ramp(1, 40, 32'h7FF_FFFF, 32'hFF_FFFF, 32'h1000);
  u_apb.write(REG_RAMP_AGE, 32'(RAMP_AGE_RESET));
  u_idle.grant_limit = ramp_request_bound(RAMP_AGE_RESET);
  for (int c = 0; c < core_count; c++) restores[c] = u_idle_dev.restores[c];
  pulse_wake(gated, when);
  start = cycle;
  while (!(pwr_sw_on[1] && pwr_good[1] && core_iso[1]) && cycle - start < 400) @(negedge clk);
  if (!(pwr_sw_on[1] && pwr_good[1] && core_iso[1]))
    report_error("core 1 never reached power good in its wake");
  $display("tb: cycle %0d core 1 powered and isolated, restore %0d, core 2 in %s", cycle,
           ret_restore[1], u_idle.state[2].name());
  warm_reset(8, "wake");

  // The read in the first cycle after reset sees the wake still running
  check_first_read(1, IDLE_TRANSITION, "wake");
  after_warm_reset();
  open_ramp_after_reset();
  u_idle.grant_limit = hold_left() + ramp_request_bound(RAMP_AGE_RESET);
  wait_idle_all(gated, msk_tb_idle_pkg::ST_ACTIVE, hold_left() + 40 * ramp_bound() + 400,
                "wake after reset");
  for (int c = 1; c < 8; c++) begin
    if (u_idle_dev.restores[c] != restores[c] + 1)
      report_error($sformatf("core %0d woke without exactly one restore", c));
  end
  require(msk_tb_idle_pkg::ST_RESTORE_RELEASE, msk_tb_idle_pkg::ST_CLOCK_WAIT);
  require(msk_tb_idle_pkg::ST_POWER_GATED, msk_tb_idle_pkg::ST_RAMP_POWER);
  check_transitions("rv_reset_wake");
endtask

// Reset of the block alone with clock-gated cores beside a running one
task automatic test_rv_reset_clock_gated();
  localparam int unsigned SLOT_TIME = 20;
  logic [NUM_CORES-1:0] gated;
  longint unsigned on[$];

  gated = '0;
  for (int c = 1; c < 8; c++) gated[c] = 1'b1;
  set_equal_load(160);
  idle_bring_up();
  clock_gate(gated);
  warm_reset(8, "clock-gated");

  // The read in the first cycle after reset sees the cores still clock-gated
  check_first_read(1, IDLE_CLOCK_GATED, "clock-gated");
  after_warm_reset();
  watch_still(gated, 300, "clock-gated after reset");
  for (int c = 1; c < 8; c++) begin
    if (u_idle.state[c] != msk_tb_idle_pkg::ST_CLOCK_GATED)
      report_error($sformatf("core %0d in %s after reset", c, u_idle.state[c].name()));
  end
  if (!core_clk_en[0]) report_error("core 0 stopped by the reset");

  // The clocks come back one slot at a time
  program_ramp(1, SLOT_TIME, 32'h7FF_FFFF, 32'hFF_FFFF, 32'h1000);
  u_apb.write(REG_RAMP_AGE, 32'(RAMP_AGE_RESET));
  u_idle.grant_limit = hold_left() + ramp_request_bound(RAMP_AGE_RESET);
  wake_and_count(gated, 1'b0, "wake of the clock-gated cores");
  for (int c = 1; c < 8; c++) on.push_back(u_idle.clock_on_cycle[c]);
  on.sort();
  for (int i = 1; i < on.size(); i++) begin
    if (on[i] < on[i-1] + SLOT_TIME)
      report_error(
          $sformatf(
          "two clocks enabled %0d cycles apart with one slot of %0d", on[i] - on[i-1], SLOT_TIME));
  end
  $display("tb: clocks of cores 1 to 7 enabled over %0d cycles", on[$] - on[0]);
  check_transitions("rv_reset_clock_gated");
endtask

// A gate and wake between a window close and its estimate keeps the wake level
task automatic test_rv_wake_hold();
  localparam int unsigned WAKE_LEVEL = 3;
  longint unsigned when;
  longint unsigned closed;

  set_equal_load(160);
  idle_bring_up();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  wait_windows(2);

  // Core 1 ran through the window that has just closed, then gates and wakes
  wait_window_phase(WINDOW_CYCLES - 1);
  closed = cycle;
  clock_gate(one_core(1));
  pulse_wake(one_core(1), when);
  wait_idle_state(1, msk_tb_idle_pkg::ST_ACTIVE, 40, "wake before the estimate");
  if (cycle - closed >= COMMIT_CYCLES_TB)
    report_error($sformatf("wake took until close + %0d", cycle - closed));
  $display("tb: core 1 woken at close + %0d, active at close + %0d", when - closed, cycle - closed);

  // Through the estimate of that window and the next, the cap stays at the wake level
  wait_window_phase(COMMIT_CYCLES_TB + 8);
  check_idle_word(1, IDLE_ACTIVE, 1'b1, WAKE_LEVEL, "after the estimate of the window before");
  wait_window_phase(WINDOW_CYCLES - 1);
  wait_window_phase(COMMIT_CYCLES_TB + 8);
  check_idle_word(1, IDLE_ACTIVE, 1'b1, WAKE_LEVEL, "after the estimate of the gated window");

  // The first whole window after the wake clears the hold
  wait_window_phase(WINDOW_CYCLES - 1);
  wait_window_phase(COMMIT_CYCLES_TB + 8);
  check_idle_word(1, IDLE_ACTIVE, 1'b1, TOP_LEVEL, "after a whole window");
  check_transitions("rv_wake_hold");
endtask

// Small wakes raised again at once on one rail, and a large wake among them
task automatic test_rv_ramp_starve();
  localparam int unsigned WAKE_LEVEL = 2;
  localparam int unsigned HIGH = 12;
  localparam int unsigned STEP = 32'h1000;
  localparam int unsigned SIZE = 32'hD000;
  localparam int unsigned RATE = 32'h800;
  localparam int unsigned CHURN_CYCLES = 4000;
  localparam int unsigned LARGE_AT = 1000;
  logic [NUM_CORES-1:0] churn;
  logic [31:0] word;
  longint unsigned when;
  longint unsigned start;
  longint unsigned waited;
  int unsigned bound;
  int unsigned wakes;
  bit ready;
  bit big_done;

  churn = '0;
  for (int c = 1; c < 8; c++) if (c != 4) churn[c] = 1'b1;
  set_equal_load(160);
  idle_bring_up();
  load_bank(BANK_CHAR);
  idle_enable_loop();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  set_core_limits(4, HIGH, HIGH);
  start = cycle;
  do begin
    wait_cycles(16);
    ready = u_clkgen.level[4] == HIGH && !clkgen_req[4];
  end while (!ready && cycle - start < 20000);
  if (!ready) report_error($sformatf("core 4 not at level %0d", HIGH));

  // Core 4's clock channel faults while it is gated, so its wake is charged at level 12
  u_clkgen.mode[4] = DEV_NEVER_ACK;
  clock_gate(one_core(4));
  start = cycle;
  do begin
    wait_cycles(50);
    u_apb.read(REG_CLK_TIMEOUT, word);
  end while (!word[4] && cycle - start < 4 * SEQ_CLK_TIMEOUT);
  if (!word[4]) report_error("core 4 clock channel did not time out");

  // Six cores gate and wake over and over at the wake level, each wake a small step
  program_ramp(8, 0, SIZE, RATE, STEP);
  u_apb.write(REG_RAMP_AGE, 32'(RAMP_AGE_RESET));
  bound = ramp_request_bound(RAMP_AGE_RESET);
  u_idle.grant_limit = bound;
  $display("tb: small step 0x%0h, large step 0x%0h, bucket 0x%0h, refill 0x%0h, W %0d cycles",
           ramp_steps[WAKE_LEVEL], ramp_steps[HIGH], SIZE, RATE, bound);
  wakes = 0;
  big_done = 1'b0;
  waited = 0;
  when = 0;
  for (int n = 0; n < CHURN_CYCLES; n++) begin
    @(negedge clk);
    wake_event = '0;
    for (int c = 1; c < 8; c++) begin
      if (!churn[c]) continue;
      if (u_idle.state[c] == msk_tb_idle_pkg::ST_ACTIVE) begin
        idle_req[c] = !idle_req[c] && u_idle.armed[c];
      end else if (u_idle.state[c] == msk_tb_idle_pkg::ST_CLOCK_GATED) begin
        idle_req[c] = 1'b0;
        if (!u_idle.wake_remembered[c]) begin
          wake_event[c] = 1'b1;
          wakes++;
        end
      end
    end
    if (n == LARGE_AT) begin
      wake_event[4] = 1'b1;
      when = cycle;
      $display("tb: cycle %0d large wake of core 4 among %0d small wakes so far", cycle, wakes);
    end
    if (n > LARGE_AT && !big_done && u_idle.state[4] == msk_tb_idle_pkg::ST_ACTIVE) begin
      big_done = 1'b1;
      waited   = u_idle.clock_on_cycle[4] - when;
    end
  end
  wake_event = '0;
  idle_req   = idle_req & ~churn;

  // Wake the cores that gated in the last cycles of the churn
  @(negedge clk);
  for (int c = 1; c < 8; c++) begin
    wake_event[c] = churn[c] && u_idle.state[c] == msk_tb_idle_pkg::ST_CLOCK_GATED &&
        !u_idle.wake_remembered[c];
  end
  @(negedge clk);
  wake_event = '0;
  $display("tb: %0d small wakes in %0d cycles", wakes, CHURN_CYCLES);
  if (wakes < CHURN_CYCLES / 40) report_error($sformatf("only %0d small wakes", wakes));
  if (!big_done) begin
    report_error($sformatf(
                 "large wake not granted in %0d cycles of small wakes, W is %0d",
                 CHURN_CYCLES - LARGE_AT,
                 bound
                 ));
  end else begin
    $display("tb: large wake clocked %0d cycles after its event, W %0d, age limit %0d", waited,
             bound, RAMP_AGE_RESET);
    if (waited > bound + 3) report_error("large wake later than W");
    if (waited <= RAMP_AGE_RESET) report_error("large wake granted before it aged");
  end
  wait_idle_all(churn | one_core(4), msk_tb_idle_pkg::ST_ACTIVE, 4 * bound, "end of the churn");
  read_idle(4, word);
  u_clkgen.mode[4] = DEV_NORMAL;
  check_transitions("rv_ramp_starve");
endtask

// Run a test of this file, telling whether the name is one of them
task automatic run_rv_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "rv_reset_entry": test_rv_reset_entry();
    "rv_reset_wake": test_rv_reset_wake();
    "rv_reset_clock_gated": test_rv_reset_clock_gated();
    "rv_wake_hold": test_rv_wake_hold();
    "rv_ramp_starve": test_rv_ramp_starve();
    default: known = 1'b0;
  endcase
endtask
