// Idle-state unit testbench with its bound checker

module msk_idle_states_tb
  import msk_pkg::*;
;

  localparam int unsigned NUM_CORES = 2;
  localparam int unsigned NUM_RAILS = 1;
  localparam int unsigned TIMEOUT = 20;
  localparam int unsigned GATE_CYCLES = 256;
  localparam int unsigned DEVICE_DELAY = 3;
  localparam int unsigned GRANT_DELAY = 5;
  localparam int unsigned WAKE_LEVEL = 4;

  // Waits as the checker classifies them
  localparam int unsigned KIND_ISOLATED = 1;
  localparam int unsigned KIND_SAVE = 2;
  localparam int unsigned KIND_RESTORE = 3;
  localparam int unsigned KIND_SWITCH_OFF = 4;
  localparam int unsigned KIND_CLOCK = 5;
  localparam int unsigned NUM_KINDS = 6;

  typedef enum int {
    HOLD_NONE,
    HOLD_ISO_ON,
    HOLD_SAVE,
    HOLD_SAVE_RELEASE,
    HOLD_SWITCH_OFF,
    HOLD_SWITCH_ON,
    HOLD_RESTORE,
    HOLD_RESTORE_RELEASE,
    HOLD_CLOCK,
    NUM_HOLDS
  } hold_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;
  logic [NUM_CORES-1:0] idle_req = '0;
  logic [NUM_CORES-1:0] wake_event = '0;
  logic [NUM_CORES-1:0] ret_save_ack = '0;
  logic [NUM_CORES-1:0] ret_restore_ack = '0;
  logic [NUM_CORES-1:0] pwr_good = '1;
  logic [NUM_CORES-1:0] core_clk_en;
  logic [NUM_CORES-1:0] core_iso;
  logic [NUM_CORES-1:0] ret_save;
  logic [NUM_CORES-1:0] ret_restore;
  logic [NUM_CORES-1:0] pwr_sw_on;
  hold_e hold = HOLD_NONE;
  bit grant_on = 1'b1;
  int unsigned save_count = 0;
  int unsigned restore_count = 0;
  int unsigned power_count = 0;
  int unsigned grant_count = 0;
  int unsigned cycle = 0;
  int unsigned deepest[NUM_KINDS];
  int errors = 0;
  string test_name;

  msk_cfg_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) cfg ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) cap ();
  msk_ramp_if #(.NUM_CORES(NUM_CORES)) ramp ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  msk_idle_states #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .warm_rst(warm_rst),
      .idle_req(idle_req),
      .wake_event(wake_event),
      .ret_save_ack(ret_save_ack),
      .ret_restore_ack(ret_restore_ack),
      .pwr_good(pwr_good),
      .core_clk_en(core_clk_en),
      .core_iso(core_iso),
      .ret_save(ret_save),
      .ret_restore(ret_restore),
      .pwr_sw_on(pwr_sw_on),
      .cfg(cfg),
      .opstate(opstate),
      .temp(temp),
      .est(est),
      .idle(idle),
      .cap(cap),
      .ramp(ramp),
      .status(status)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
  endtask

  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  // Core 0's devices answer after DEVICE_DELAY cycles, except the answer a case holds back
  always @(posedge clk) begin
    if (ret_save[0] != ret_save_ack[0] &&
        hold != (ret_save[0] ? HOLD_SAVE : HOLD_SAVE_RELEASE)) begin
      save_count <= save_count + 1;
      if (save_count == DEVICE_DELAY - 1) ret_save_ack[0] <= ret_save[0];
    end else begin
      save_count <= 0;
    end
    if (hold == HOLD_ISO_ON) ret_save_ack[0] <= 1'b1;
    if (ret_restore[0] != ret_restore_ack[0] &&
        hold != (ret_restore[0] ? HOLD_RESTORE : HOLD_RESTORE_RELEASE)) begin
      restore_count <= restore_count + 1;
      if (restore_count == DEVICE_DELAY - 1) ret_restore_ack[0] <= ret_restore[0];
    end else begin
      restore_count <= 0;
    end
    if (pwr_sw_on[0] != pwr_good[0] &&
        hold != (pwr_sw_on[0] ? HOLD_SWITCH_ON : HOLD_SWITCH_OFF)) begin
      power_count <= power_count + 1;
      if (power_count == DEVICE_DELAY - 1) pwr_good[0] <= pwr_sw_on[0];
    end else begin
      power_count <= 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (grant_on && ramp.req[c] && !ramp.grant[c] && grant_count == GRANT_DELAY - 1)
        ramp.grant[c] <= 1'b1;
      else ramp.grant[c] <= 1'b0;
    end
    if (grant_on && ramp.req != '0 && ramp.grant == '0) grant_count <= grant_count + 1;
    else grant_count <= 0;
  end

  // Deepest cycle of each wait that the checker has timed
  always @(posedge clk) begin
    int unsigned kind;
    int unsigned index;
    kind  = int'(u_dut.u_idle_states_chk.wait_kind[0]);
    index = int'(u_dut.u_idle_states_chk.wait_index[0]);
    if (rst_n && kind < NUM_KINDS && index > deepest[kind]) deepest[kind] = index;
  end

  // Power-on reset with the loop running at the wake level
  task automatic start_up();
    rst_n <= 1'b0;
    warm_rst <= 1'b0;
    hold = HOLD_NONE;
    grant_on = 1'b1;
    pwr_good <= '1;
    ret_save_ack <= '0;
    ret_restore_ack <= '0;
    idle_req <= '0;
    wake_event <= '0;
    cfg.idle_timeout = timer_t'(TIMEOUT);
    cfg.wake_level = level_t'(WAKE_LEVEL);
    cfg.idle_fault_clr = '0;
    cfg.loop_en = 1'b1;
    opstate.ceiling = {NUM_CORES{level_t'(WAKE_LEVEL)}};
    opstate.core_fault = '0;
    opstate.clk_fresh = '0;
    opstate.init_done = 1'b1;
    temp.critical = 1'b0;
    est.window_close = 1'b0;
    est.window_done = 1'b0;
    repeat (4) tick();
    rst_n <= 1'b1;
    repeat (4) tick();
    for (int k = 0; k < NUM_KINDS; k++) deepest[k] = 0;
    if (status.idle_fault != '0 || core_clk_en != '1)
      fail("cores not active and clean after reset");
  endtask

  task automatic wait_until(string what, int unsigned limit);
    int unsigned waited = 0;
    bit done = 1'b0;
    while (!done && waited <= limit) begin
      case (what)
        "clock off": done = !core_clk_en[0];
        "clock on": done = core_clk_en[0];
        "power off": done = !pwr_good[0] && !pwr_sw_on[0];
        "fault": done = status.idle_fault[0];
        default: done = 1'b1;
      endcase
      if (!done) tick();
      waited++;
    end
    if (!done) fail($sformatf("core 0: %s not reached in %0d cycles", what, limit));
  endtask

  task automatic pulse_wake();
    wake_event[0] <= 1'b1;
    tick();
    wake_event[0] <= 1'b0;
  endtask

  // Power-gate core 0 and wake it, every wait answered
  task automatic full_cycle();
    idle_req[0] <= 1'b1;
    wait_until("clock off", 10);
    wait_until("power off", GATE_CYCLES + 8 * DEVICE_DELAY + 20);
    idle_req[0] <= 1'b0;
    tick();
    pulse_wake();
    wait_until("clock on", 10 * GRANT_DELAY + 8 * DEVICE_DELAY);
  endtask

  // Hold one answer back until the wait faults
  task automatic hold_case(hold_e which, int unsigned kind);
    start_up();
    $display("[%0t] %s held past the timeout", $time, which.name());
    if (which inside {HOLD_SWITCH_ON, HOLD_RESTORE, HOLD_RESTORE_RELEASE}) begin
      idle_req[0] <= 1'b1;
      wait_until("power off", GATE_CYCLES + 8 * DEVICE_DELAY + 20);
      idle_req[0] <= 1'b0;
      tick();
      hold = which;
      pulse_wake();
    end else if (which == HOLD_CLOCK) begin
      idle_req[0] <= 1'b1;
      wait_until("clock off", 10);
      idle_req[0] <= 1'b0;
      opstate.ceiling[0] = LEVEL_W'(TOP_LEVEL);
      tick();
      pulse_wake();
    end else begin
      hold = which;
      idle_req[0] <= 1'b1;
    end
    wait_until("fault", GATE_CYCLES + 10 * GRANT_DELAY + 8 * DEVICE_DELAY + 2 * TIMEOUT);
    if (deepest[kind] != TIMEOUT - 1)
      fail($sformatf(
           "%s: checker timed %0d cycles of the wait, expected %0d",
           which.name(),
           deepest[kind] + 1,
           TIMEOUT
           ));
    repeat (TIMEOUT) tick();
    idle_req[0] <= 1'b0;
  endtask

  task automatic test_waits();
    start_up();
    $display("[%0t] power cycle with every answer in time", $time);
    full_cycle();
    for (int k = 1; k < NUM_KINDS; k++) begin
      if (deepest[k] >= TIMEOUT - 1)
        fail($sformatf("answered wait of kind %0d timed %0d cycles", k, deepest[k] + 1));
    end
    if (deepest[KIND_SAVE] == 0 || deepest[KIND_RESTORE] == 0 || deepest[KIND_SWITCH_OFF] == 0)
      fail("checker did not time the save, restore and switch-off waits");
    hold_case(HOLD_ISO_ON, KIND_ISOLATED);
    hold_case(HOLD_SAVE, KIND_SAVE);
    hold_case(HOLD_SAVE_RELEASE, KIND_ISOLATED);
    hold_case(HOLD_SWITCH_OFF, KIND_SWITCH_OFF);
    hold_case(HOLD_SWITCH_ON, KIND_ISOLATED);
    hold_case(HOLD_RESTORE, KIND_RESTORE);
    hold_case(HOLD_RESTORE_RELEASE, KIND_ISOLATED);
    hold_case(HOLD_CLOCK, KIND_CLOCK);
  endtask

  // Core 0 under a critical shutdown: no ramp request, switch open, power-gated
  task automatic expect_gated(int unsigned cycles, string what);
    for (int unsigned i = 0; i < cycles; i++) begin
      if (ramp.req[0] || pwr_sw_on[0] || core_clk_en[0] || !core_iso[0]) begin
        fail($sformatf("%s: ramp %0b, switch %0b, clock %0b, isolation %0b %0d cycles on", what,
                       ramp.req[0], pwr_sw_on[0], core_clk_en[0], core_iso[0], i));
        return;
      end
      if (rst_n && i > 1 && idle.state[0] != IDLE_POWER_GATED) begin
        fail($sformatf("%s: idle state %s %0d cycles on", what, idle.state[0].name(), i));
        return;
      end
      tick();
    end
  endtask

  // Reset of the block alone, with critical kept high as the thermal manager keeps it
  task automatic warm_reset(int unsigned cycles, string what);
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    opstate.init_done = 1'b0;
    opstate.clk_fresh = '1;
    opstate.ceiling = {NUM_CORES{LEVEL_W'(TOP_LEVEL)}};
    tick();
    expect_gated(cycles - 1, {what, ", in the reset"});
    rst_n <= 1'b1;
    warm_rst <= 1'b0;
    tick();
  endtask

  task automatic power_off();
    idle_req[0] <= 1'b1;
    wait_until("power off", GATE_CYCLES + 8 * DEVICE_DELAY + 20);
    idle_req[0] <= 1'b0;
    tick();
  endtask

  task automatic wait_request(string what);
    int unsigned waited = 0;
    while (!ramp.req[0] && waited < 10) begin
      tick();
      waited++;
    end
    if (!ramp.req[0]) fail({what, ": no ramp request"});
  endtask

  task automatic test_critical();
    start_up();
    $display("[%0t] remembered wake under critical through a reset of the block alone", $time);
    power_off();
    temp.critical = 1'b1;
    tick();
    pulse_wake();
    expect_gated(100, "wake event under critical");
    warm_reset(6, "remembered wake");
    expect_gated(300, "remembered wake after the reset");

    start_up();
    $display("[%0t] critical rises while a power wake waits for its grant", $time);
    power_off();
    grant_on = 1'b0;
    pulse_wake();
    wait_request("power wake before critical");
    temp.critical = 1'b1;
    repeat (4) tick();
    grant_on = 1'b1;
    repeat (2 * GRANT_DELAY) tick();
    expect_gated(200, "power wake granted under critical");

    start_up();
    $display("[%0t] reset of the block alone while a power wake waits under critical", $time);
    power_off();
    grant_on = 1'b0;
    pulse_wake();
    wait_request("power wake before the reset");
    temp.critical = 1'b1;
    tick();
    grant_on = 1'b1;
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    repeat (6) tick();
    rst_n <= 1'b1;
    warm_rst <= 1'b0;
    tick();
    expect_gated(200, "power wake cut by the reset under critical");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "waits";
    $display("[0] test %s", test_name);
    case (test_name)
      "waits": test_waits();
      "critical": test_critical();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
