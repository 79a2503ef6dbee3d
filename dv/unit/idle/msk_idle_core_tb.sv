// Idle core testbench

module msk_idle_core_tb
  import msk_pkg::*;
;

  localparam logic [3:0] UNUSED_CODE = 4'd15;
  localparam logic [3:0] FAULT_ENTRY_CODE = 4'd13;
  localparam logic [3:0] CLOCK_GATED_CODE = 4'd1;
  localparam logic [3:0] POWER_GATED_CODE = 4'd6;
  localparam logic [3:0] RAMP_POWER_CODE = 4'd7;

  // Chapter figures: idle_timeout of the waits, dwell before power gating
  localparam int unsigned TIMEOUT = 20;
  localparam int unsigned GATE_CYCLES = 256;
  localparam int unsigned DEVICE_DELAY = 3;
  localparam int unsigned GRANT_DELAY = 5;
  localparam int unsigned WAKE_LEVEL = 4;

  // Device answers a test can hold back
  typedef enum int {
    SAVE_RISE,
    SAVE_FALL,
    RESTORE_RISE,
    RESTORE_FALL,
    POWER_OFF,
    POWER_ON,
    NUM_ANSWERS
  } answer_e;

  // Timed waits of the chapter
  typedef enum int {
    WAIT_ISO_ON,
    WAIT_SAVE,
    WAIT_SAVE_RELEASE,
    WAIT_SWITCH_OFF,
    WAIT_SWITCH_ON,
    WAIT_RESTORE,
    WAIT_RESTORE_RELEASE,
    WAIT_CLOCK,
    NUM_WAITS
  } wait_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst = 1'b0;
  logic idle_req = 1'b0;
  logic wake_event = 1'b0;
  logic fault_clr = 1'b0;
  logic pwr_good = 1'b1;
  logic ret_save_ack = 1'b0;
  logic ret_restore_ack = 1'b0;
  logic ramp_grant = 1'b0;
  level_t ceiling = level_t'(WAKE_LEVEL);
  level_t wake_level = level_t'(WAKE_LEVEL);
  logic clock_fault = 1'b0;
  logic clock_fresh = 1'b0;
  logic sequencer_ready = 1'b1;
  logic critical = 1'b0;
  timer_t timeout_limit = timer_t'(99);
  logic switch_seen = 1'b0;
  logic core_clk_en;
  logic core_iso;
  logic ret_save;
  logic ret_restore;
  logic pwr_sw_on;
  logic ramp_req;
  level_t ramp_level;
  idle_state_e state;
  logic powered;
  logic waking;
  level_t cap;
  logic fault;
  int errors = 0;
  string test_name;

  // Device and ramp limiter models
  bit device_on = 1'b0;
  bit grant_on = 1'b0;
  bit save_ack_high = 1'b0;
  bit held[NUM_ANSWERS];
  int unsigned save_count = 0;
  int unsigned restore_count = 0;
  int unsigned power_count = 0;
  int unsigned grant_count = 0;

  // Monitor records
  int unsigned cycle = 0;
  int unsigned req_cycle = 0;
  int unsigned req_level = 0;
  int unsigned requests = 0;
  int unsigned grant_cycle = 0;
  int unsigned granted_level = 15;
  int unsigned clock_on_cycle = 0;
  int unsigned iso_off_cycle = 0;
  int unsigned fault_on_cycle = 0;
  int unsigned restores = 0;
  bit restore_owed = 1'b0;
  logic clk_en_before = 1'b0;
  logic iso_before = 1'b0;
  logic req_before = 1'b0;
  logic fault_before = 1'b0;
  logic restore_before = 1'b0;
  logic switch_before = 1'b0;
  logic critical_before = 1'b0;
  int unsigned crit_switch_closes = 0;
  level_t ceiling_sampled = '0;

  msk_idle_core u_dut (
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
      .timeout_limit(timeout_limit),
      .wake_level(wake_level),
      .fault_clr(fault_clr),
      .ceiling(ceiling),
      .clock_fault(clock_fault),
      .clock_fresh(clock_fresh),
      .sequencer_ready(sequencer_ready),
      .critical(critical),
      .window_close(1'b0),
      .window_done(1'b0),
      .ramp_req(ramp_req),
      .ramp_level(ramp_level),
      .ramp_grant(ramp_grant),
      .state(state),
      .powered(powered),
      .waking(waking),
      .cap(cap),
      .fault(fault)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
  endtask

  // Answer each handshake after DEVICE_DELAY cycles unless the test holds it back
  always @(posedge clk) begin
    if (device_on) begin
      if (ret_save != ret_save_ack && !held[ret_save?SAVE_RISE : SAVE_FALL]) begin
        save_count <= save_count + 1;
        if (save_count == DEVICE_DELAY - 1) ret_save_ack <= ret_save;
      end else begin
        save_count <= 0;
      end
      if (save_ack_high) ret_save_ack <= 1'b1;
      if (ret_restore != ret_restore_ack && !held[ret_restore?RESTORE_RISE : RESTORE_FALL]) begin
        restore_count <= restore_count + 1;
        if (restore_count == DEVICE_DELAY - 1) ret_restore_ack <= ret_restore;
      end else begin
        restore_count <= 0;
      end
      if (pwr_sw_on != pwr_good && !held[pwr_sw_on?POWER_ON : POWER_OFF]) begin
        power_count <= power_count + 1;
        if (power_count == DEVICE_DELAY - 1) pwr_good <= pwr_sw_on;
      end else begin
        power_count <= 0;
      end
    end
    if (grant_on && ramp_req && !ramp_grant) begin
      grant_count <= grant_count + 1;
      if (grant_count == GRANT_DELAY - 1) ramp_grant <= 1'b1;
    end else begin
      grant_count <= 0;
      ramp_grant  <= 1'b0;
    end
  end

  // Record the port events of each cycle and check the rules that hold in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (ramp_req && !req_before) begin
        req_cycle = cycle;
        req_level = ramp_level;
        requests++;
      end
      if (ramp_req && ramp_grant) begin
        grant_cycle   = cycle;
        granted_level = ramp_level;
      end
      if (!pwr_sw_on) restore_owed = 1'b1;
      if (ret_restore && !restore_before) restores++;
      if (core_clk_en && !clk_en_before) begin
        clock_on_cycle = cycle;
        if (ceiling_sampled > granted_level)
          fail($sformatf(
               "clock enabled with the ceiling %0d above the charged level %0d",
               ceiling_sampled,
               granted_level
               ));
      end
      if (!core_iso && iso_before) begin
        iso_off_cycle = cycle;
        if (restore_owed) fail("isolation released without the restore");
      end
      if (fault && !fault_before) fault_on_cycle = cycle;
      if (ret_restore && ret_restore_ack) restore_owed = 1'b0;
    end else if (warm_rst) begin
      if (core_clk_en && !clk_en_before) fail("clock enabled in a reset of the block alone");
    end else begin
      restore_owed = !pwr_good;
    end
    if (pwr_sw_on && !switch_before && critical_before && (rst_n || warm_rst)) begin
      crit_switch_closes++;
      fail("power switch closed at the end of a cycle with critical high");
    end
    switch_before = pwr_sw_on;
    critical_before = critical;
    clk_en_before = core_clk_en;
    iso_before = core_iso;
    req_before = ramp_req;
    fault_before = fault;
    restore_before = ret_restore;
  end

  // Ceiling as the core sampled it at the last edge
  always @(posedge clk) ceiling_sampled <= ceiling;

  // Step to the middle of the next cycle, after the monitor
  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  // Power-on reset with the sequencer running at the wake level
  task automatic start_up(bit fresh);
    rst_n <= 1'b0;
    warm_rst <= 1'b0;
    pwr_good <= 1'b1;
    device_on = 1'b1;
    grant_on = 1'b1;
    save_ack_high = 1'b0;
    for (int i = 0; i < NUM_ANSWERS; i++) held[i] = 1'b0;
    ret_save_ack <= 1'b0;
    ret_restore_ack <= 1'b0;
    timeout_limit = timer_t'(TIMEOUT - 1);
    wake_level = level_t'(WAKE_LEVEL);
    clock_fault = 1'b0;
    clock_fresh = fresh;
    sequencer_ready = !fresh;
    critical = 1'b0;
    ceiling = fresh ? LEVEL_W'(TOP_LEVEL) : level_t'(WAKE_LEVEL);
    idle_req   <= 1'b0;
    wake_event <= 1'b0;
    fault_clr  <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    restores = 0;
    requests = 0;
    repeat (4) tick();
    if (fault || !core_clk_en || core_iso) fail("core not active and clean after reset");
  endtask

  // Wait at the falling edge for a port to take a value
  function automatic logic port(string name);
    case (name)
      "clk_en": return core_clk_en;
      "iso": return core_iso;
      "save": return ret_save;
      "restore": return ret_restore;
      "switch": return pwr_sw_on;
      "power_good": return pwr_good;
      "ramp": return ramp_req;
      "fault": return fault;
      default: return 1'bx;
    endcase
  endfunction

  task automatic wait_port(string name, logic value, int unsigned limit, string what);
    int unsigned waited = 0;
    while (port(
        name
    ) !== value && waited < limit) begin
      tick();
      waited++;
    end
    if (port(name) !== value)
      fail($sformatf("%s: %s not %0b after %0d cycles", what, name, value, limit));
  endtask

  // Gate the clock with a fresh idle request
  task automatic clock_gate();
    tick();
    idle_req <= 1'b1;
    wait_port("clk_en", 1'b0, 10, "clock gating");
  endtask

  // Gate the clock, then the power after the dwell
  task automatic power_gate();
    clock_gate();
    wait_port("switch", 1'b0, GATE_CYCLES + 8 * DEVICE_DELAY + 20, "power gating");
    wait_port("power_good", 1'b0, DEVICE_DELAY + 2, "power gating");
    tick();
    idle_req <= 1'b0;
    tick();
  endtask

  task automatic pulse_wake();
    wake_event <= 1'b1;
    tick();
    wake_event <= 1'b0;
  endtask

  task automatic clear_fault();
    fault_clr <= 1'b1;
    tick();
    fault_clr <= 1'b0;
  endtask

  // A wake must raise a ramp request at the expected level
  task automatic expect_request(int unsigned level, string what);
    int unsigned called = cycle;
    wait_port("ramp", 1'b1, 10, what);
    if (req_cycle < called) fail($sformatf("%s: no new ramp request", what));
    if (req_level != level)
      fail($sformatf("%s: ramp request charged at level %0d, expected %0d", what, req_level, level
           ));
  endtask

  // After a grant the clock comes on at the second edge when the ceiling allows it
  task automatic expect_clock_after_grant(string what);
    wait_port("clk_en", 1'b1, 10 * GRANT_DELAY, what);
    if (core_clk_en && clock_on_cycle != grant_cycle + 2)
      fail($sformatf(
           "%s: clock enabled %0d cycles after the grant, expected 2",
           what,
           clock_on_cycle - grant_cycle
           ));
  endtask

  task automatic expect_clock_after_isolation(string what);
    wait_port("clk_en", 1'b1, 10 * GRANT_DELAY, what);
    if (core_clk_en && clock_on_cycle != iso_off_cycle + 1)
      fail($sformatf(
           "%s: clock enabled %0d cycles after isolation dropped, expected 1",
           what,
           clock_on_cycle - iso_off_cycle
           ));
  endtask

  // A wake before the loop's first request is charged at the ceiling and not held back
  task automatic test_fresh_wake();
    start_up(1'b1);
    $display("[%0t] clock-gated wake before the first enable", $time);
    clock_gate();
    idle_req <= 1'b0;
    pulse_wake();
    expect_request(TOP_LEVEL, "fresh clock wake");
    expect_clock_after_grant("fresh clock wake");

    $display("[%0t] power-gated wake before the first enable", $time);
    repeat (4) tick();
    power_gate();
    pulse_wake();
    expect_request(TOP_LEVEL, "fresh power wake");
    expect_clock_after_isolation("fresh power wake");
    if (restores != 1) fail($sformatf("fresh power wake: %0d restores, expected 1", restores));

    $display("[%0t] loop enabled, clock channel not yet requested", $time);
    sequencer_ready = 1'b1;
    repeat (4) tick();
    clock_gate();
    idle_req <= 1'b0;
    pulse_wake();
    expect_request(TOP_LEVEL, "fresh channel after the enable");
    expect_clock_after_grant("fresh channel after the enable");

    $display("[%0t] first request seen, wake at the wake level", $time);
    clock_fresh = 1'b0;
    ceiling = level_t'(WAKE_LEVEL + 2);
    repeat (4) tick();
    clock_gate();
    idle_req <= 1'b0;
    pulse_wake();
    expect_request(WAKE_LEVEL, "wake after the first request");
    repeat (2 * GRANT_DELAY) tick();
    if (core_clk_en) fail("clock enabled above the charged level");
    ceiling = level_t'(WAKE_LEVEL);
    wait_port("clk_en", 1'b1, 4, "wake after the ceiling fell");
    if (fault) fail("idle fault in a fresh wake");
  endtask

  // Cut a wake by a reset of the block alone and leave the loop off
  task automatic warm_reset_fresh(int unsigned cycles);
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    sequencer_ready = 1'b0;
    clock_fresh = 1'b1;
    ceiling = LEVEL_W'(TOP_LEVEL);
    repeat (cycles) tick();
    rst_n <= 1'b1;
    warm_rst <= 1'b0;
  endtask

  task automatic test_reset_wake();
    int unsigned restores_seen;
    start_up(1'b0);
    $display("[%0t] wake from power gating charged at the wake level", $time);
    power_gate();
    held[RESTORE_RISE] = 1'b1;
    pulse_wake();
    expect_request(WAKE_LEVEL, "wake before the reset");
    wait_port("restore", 1'b1, 10 * GRANT_DELAY + 4 * DEVICE_DELAY, "restore before the reset");
    repeat (3) tick();
    restores_seen = restores;

    $display("[%0t] reset of the block alone in RESTORE, loop left off", $time);
    held[RESTORE_RISE] = 1'b0;
    warm_reset_fresh(4);
    wait_port("iso", 1'b0, 8 * DEVICE_DELAY + 20, "wake after the reset");
    if (restores != restores_seen + 1) fail("restore not run again after the reset");
    if (core_clk_en) fail("clock enabled with isolation");
    expect_request(TOP_LEVEL, "new charge after the reset");
    if (req_cycle != iso_off_cycle + 1)
      fail($sformatf(
           "new charge requested %0d cycles after isolation dropped, expected 1",
           req_cycle - iso_off_cycle
           ));
    expect_clock_after_grant("wake after the reset");
    if (fault) fail("idle fault in the wake after the reset");

    $display("[%0t] reset of the block alone in CLOCK_WAIT, loop left off", $time);
    start_up(1'b0);
    clock_gate();
    idle_req <= 1'b0;
    ceiling = level_t'(WAKE_LEVEL + 4);
    pulse_wake();
    expect_request(WAKE_LEVEL, "clock wake before the reset");
    wait_port("ramp", 1'b0, 10 * GRANT_DELAY, "grant before the reset");
    repeat (5) tick();
    if (core_clk_en) fail("clock enabled above the charged level");
    warm_reset_fresh(3);
    expect_request(TOP_LEVEL, "clock wake after the reset");
    expect_clock_after_grant("clock wake after the reset");
    if (fault) fail("idle fault in the clock wake after the reset");
  endtask

  // A power-gated core under a critical shutdown stays gated: no wake starts and the switch
  // stays open, in every cycle of a reset of the block alone and after it
  task automatic expect_gated_under_critical(int unsigned cycles, string what);
    for (int unsigned i = 0; i < cycles; i++) begin
      if (ramp_req) begin
        fail($sformatf("%s: ramp request %0d cycles on", what, i));
        return;
      end
      if (pwr_sw_on || !core_iso || core_clk_en) begin
        fail($sformatf("%s: switch %0b, isolation %0b, clock %0b %0d cycles on", what, pwr_sw_on,
                       core_iso, core_clk_en, i));
        return;
      end
      if (rst_n && i > 1 && (state != IDLE_POWER_GATED || waking)) begin
        fail($sformatf("%s: idle state %s, waking %0b %0d cycles on", what, state.name(), waking, i
             ));
        return;
      end
      tick();
    end
  endtask

  // Reset of the block alone with the critical shutdown kept, loop left off
  task automatic warm_reset_critical(int unsigned cycles, string what);
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    sequencer_ready = 1'b0;
    clock_fresh = 1'b1;
    ceiling = LEVEL_W'(TOP_LEVEL);
    tick();
    expect_gated_under_critical(cycles - 1, {what, ", in the reset"});
    rst_n <= 1'b1;
    warm_rst <= 1'b0;
    tick();
  endtask

  task automatic test_crit_wake();
    $display("[%0t] remembered wake of a gated core through a reset of the block alone", $time);
    start_up(1'b0);
    power_gate();
    critical = 1'b1;
    tick();
    pulse_wake();
    expect_gated_under_critical(200, "wake event under critical");
    warm_reset_critical(6, "remembered wake");
    expect_gated_under_critical(300, "remembered wake after the reset");

    $display("[%0t] critical rises while a power wake waits for its grant", $time);
    start_up(1'b0);
    power_gate();
    grant_on = 1'b0;
    pulse_wake();
    expect_request(WAKE_LEVEL, "power wake before critical");
    critical = 1'b1;
    repeat (4) tick();
    grant_on = 1'b1;
    wait_port("ramp", 1'b0, 2 * GRANT_DELAY, "grant under critical");
    expect_gated_under_critical(200, "power wake granted under critical");

    $display("[%0t] reset of the block alone while a power wake waits under critical", $time);
    start_up(1'b0);
    power_gate();
    grant_on = 1'b0;
    pulse_wake();
    expect_request(WAKE_LEVEL, "power wake before the reset");
    critical = 1'b1;
    repeat (2) tick();
    grant_on = 1'b1;
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    sequencer_ready = 1'b0;
    clock_fresh = 1'b1;
    ceiling = LEVEL_W'(TOP_LEVEL);
    repeat (6) tick();
    rst_n <= 1'b1;
    warm_rst <= 1'b0;
    tick();
    expect_gated_under_critical(200, "power wake cut by the reset under critical");

    $display("[%0t] clock-gated core, wake under critical through a reset of the block alone",
             $time);
    start_up(1'b0);
    clock_gate();
    idle_req <= 1'b0;
    critical = 1'b1;
    tick();
    pulse_wake();
    repeat (50) begin
      if (ramp_req || core_clk_en) fail("clock wake started under critical");
      tick();
    end
    warm_reset_fresh(6);
    repeat (100) begin
      if (ramp_req || core_clk_en) fail("clock wake started under critical after the reset");
      tick();
    end
    if (crit_switch_closes != 0)
      fail($sformatf("%0d switch closings under critical", crit_switch_closes));
  endtask

  // A sequencer that never lowers the ceiling ends the clock wait in the timeout fault
  task automatic test_clock_timeout();
    int unsigned entered;
    start_up(1'b0);
    ceiling = LEVEL_W'(TOP_LEVEL);
    $display("[%0t] clock wake with the ceiling held at 15", $time);
    clock_gate();
    idle_req <= 1'b0;
    pulse_wake();
    expect_request(WAKE_LEVEL, "clock wake");
    wait_port("ramp", 1'b0, 10 * GRANT_DELAY, "grant of the clock wake");
    entered = grant_cycle + 1;
    wait_port("fault", 1'b1, TIMEOUT + 4, "clock wait timeout");
    if (fault_on_cycle != entered + TIMEOUT)
      fail($sformatf("clock wait lasted %0d cycles, expected %0d", fault_on_cycle - entered, TIMEOUT
           ));
    if (!core_iso || core_clk_en || !pwr_sw_on || ramp_req)
      fail("clock wait timeout not on its safe side (powered, isolated, clock off)");
    repeat (3 * TIMEOUT) tick();
    if (!fault || core_clk_en || !core_iso) fail("fault or safe side not held");

    $display("[%0t] clear, the wake is taken again", $time);
    clear_fault();
    tick();
    if (fault) fail("fault not cleared");
    if (core_iso) fail("isolation held after the clear");
    expect_request(WAKE_LEVEL, "wake after the clear");
    ceiling = level_t'(WAKE_LEVEL);
    expect_clock_after_grant("wake after the clear");

    $display("[%0t] power wake with the ceiling held at 15", $time);
    ceiling = LEVEL_W'(TOP_LEVEL);
    repeat (4) tick();
    power_gate();
    pulse_wake();
    expect_request(WAKE_LEVEL, "power wake");
    wait_port("iso", 1'b0, 10 * GRANT_DELAY + 8 * DEVICE_DELAY, "restore of the power wake");
    entered = iso_off_cycle;
    wait_port("fault", 1'b1, TIMEOUT + 4, "clock wait timeout after a restore");
    if (fault_on_cycle != entered + TIMEOUT)
      fail($sformatf("clock wait lasted %0d cycles, expected %0d", fault_on_cycle - entered, TIMEOUT
           ));
    if (!core_iso || core_clk_en || !pwr_sw_on)
      fail("clock wait timeout not on its safe side (powered, isolated, clock off)");

    $display("[%0t] clear with a clock fault, the wake is charged at the ceiling", $time);
    clock_fault = 1'b1;
    clear_fault();
    expect_request(TOP_LEVEL, "wake with a clock fault");
    expect_clock_after_grant("wake with a clock fault");
    clock_fault = 1'b0;

    $display("[%0t] clear in the last cycle of the clock wait", $time);
    ceiling = LEVEL_W'(TOP_LEVEL);
    repeat (4) tick();
    clock_gate();
    idle_req <= 1'b0;
    pulse_wake();
    wait_port("ramp", 1'b1, 10, "clock wake");
    wait_port("ramp", 1'b0, 10 * GRANT_DELAY, "grant of the clock wake");
    entered = grant_cycle + 1;
    while (cycle < entered + TIMEOUT - 1) tick();
    clear_fault();
    if (!fault) fail("fault set in the cycle of its clear was lost");
    repeat (5) tick();
    if (!fault) fail("fault set in the cycle of its clear not held");
  endtask

  // Every timed wait faults exactly one timeout after its step, on the chapter's safe side
  task automatic run_wait(wait_e kind);
    int unsigned entered = 0;
    start_up(1'b0);
    $display("[%0t] %s held past its timeout", $time, kind.name());
    if (kind inside {WAIT_SWITCH_ON, WAIT_RESTORE, WAIT_RESTORE_RELEASE, WAIT_CLOCK}) begin
      if (kind != WAIT_CLOCK) power_gate();
      else clock_gate();
      idle_req <= 1'b0;
      case (kind)
        WAIT_SWITCH_ON: held[POWER_ON] = 1'b1;
        WAIT_RESTORE: held[RESTORE_RISE] = 1'b1;
        WAIT_RESTORE_RELEASE: held[RESTORE_FALL] = 1'b1;
        default: ceiling = LEVEL_W'(TOP_LEVEL);
      endcase
      pulse_wake();
      wait_port("ramp", 1'b1, 10, "wake");
      wait_port("ramp", 1'b0, 10 * GRANT_DELAY, "grant");
      case (kind)
        WAIT_SWITCH_ON: entered = grant_cycle + 1;
        WAIT_RESTORE: begin
          wait_port("restore", 1'b1, 4 * DEVICE_DELAY, "restore");
          entered = cycle;
        end
        WAIT_RESTORE_RELEASE: begin
          wait_port("restore", 1'b1, 4 * DEVICE_DELAY, "restore");
          wait_port("restore", 1'b0, 4 * DEVICE_DELAY, "restore");
          entered = cycle;
        end
        default: entered = grant_cycle + 1;
      endcase
    end else begin
      case (kind)
        WAIT_ISO_ON: save_ack_high = 1'b1;
        WAIT_SAVE: held[SAVE_RISE] = 1'b1;
        WAIT_SAVE_RELEASE: held[SAVE_FALL] = 1'b1;
        default: held[POWER_OFF] = 1'b1;
      endcase
      tick();
      idle_req <= 1'b1;
      case (kind)
        WAIT_ISO_ON: wait_port("iso", 1'b1, GATE_CYCLES + 10, "isolation");
        WAIT_SAVE: wait_port("save", 1'b1, GATE_CYCLES + 10, "save");
        WAIT_SAVE_RELEASE: begin
          wait_port("save", 1'b1, GATE_CYCLES + 10, "save");
          wait_port("save", 1'b0, 4 * DEVICE_DELAY, "save");
        end
        default: wait_port("switch", 1'b0, GATE_CYCLES + 8 * DEVICE_DELAY + 10, "switch off");
      endcase
      entered = cycle;
    end

    wait_port("fault", 1'b1, TIMEOUT + 4, kind.name());
    if (fault_on_cycle != entered + TIMEOUT)
      fail($sformatf(
           "%s lasted %0d cycles, expected %0d", kind.name(), fault_on_cycle - entered, TIMEOUT));
    if (core_clk_en || !core_iso || ret_save || ret_restore || ramp_req)
      fail($sformatf("%s: timeout not isolated with the clock and requests off", kind.name()));
    if (pwr_sw_on != (kind != WAIT_SWITCH_OFF))
      fail($sformatf("%s: switch %0b after the timeout", kind.name(), pwr_sw_on));
    repeat (2 * TIMEOUT) tick();
    if (!fault) fail($sformatf("%s: fault not held", kind.name()));
    if (pwr_sw_on != (kind != WAIT_SWITCH_OFF))
      fail($sformatf("%s: switch moved while faulted", kind.name()));
    idle_req <= 1'b0;
    save_ack_high = 1'b0;
    for (int i = 0; i < NUM_ANSWERS; i++) held[i] = 1'b0;
    clear_fault();
    tick();
    if (fault) fail($sformatf("%s: fault not cleared", kind.name()));
  endtask

  task automatic test_wait_timeouts();
    for (int k = 0; k < NUM_WAITS; k++) run_wait(wait_e'(k));
  endtask

  // Upset the state register to the unused code for one cycle
  task automatic upset();
    tick();
    force u_dut.state_q = type (u_dut.state_q)'(UNUSED_CODE);
    @(posedge clk);
    #1;
    release u_dut.state_q;
    tick();
  endtask

  // The unused code keeps a wake in progress and never drops isolation before the restore
  task automatic test_bad_state_wake();
    int unsigned restores_seen;
    start_up(1'b0);
    $display("[%0t] unused code in RESTORE", $time);
    power_gate();
    held[RESTORE_RISE] = 1'b1;
    pulse_wake();
    wait_port("restore", 1'b1, 10 * GRANT_DELAY + 4 * DEVICE_DELAY, "restore");
    repeat (3) tick();
    restores_seen = restores;
    upset();
    tick();
    if (!fault) fail("no fault after the unused code in RESTORE");
    if (!core_iso || !pwr_sw_on || core_clk_en || ret_restore)
      fail("unused code in RESTORE not parked powered, isolated, restore dropped");
    repeat (2 * TIMEOUT) tick();
    if (!core_iso || !fault) fail("isolation or fault not held after the unused code in RESTORE");
    held[RESTORE_RISE] = 1'b0;
    clear_fault();
    wait_port("iso", 1'b0, 8 * DEVICE_DELAY + 10, "wake resumed after the clear");
    if (restores != restores_seen + 1) fail("restore not run again before isolation dropped");
    expect_clock_after_isolation("wake resumed after the clear");

    $display("[%0t] unused code in RAMP_POWER", $time);
    start_up(1'b0);
    power_gate();
    grant_on = 1'b0;
    pulse_wake();
    wait_port("ramp", 1'b1, 10, "ramp request");
    repeat (3) tick();
    upset();
    tick();
    if (!fault || ramp_req || pwr_sw_on || !core_iso)
      fail("unused code in RAMP_POWER not power-gated with the fault");
    grant_on = 1'b1;
    repeat (2 * TIMEOUT) tick();
    if (ramp_req || pwr_sw_on) fail("faulted core asked to wake before the clear");
    clear_fault();
    expect_request(WAKE_LEVEL, "wake resumed after the clear");
    expect_clock_after_isolation("wake resumed after the clear");

    $display("[%0t] unused code in CLOCK_WAIT", $time);
    start_up(1'b0);
    clock_gate();
    idle_req <= 1'b0;
    ceiling = level_t'(WAKE_LEVEL + 2);
    pulse_wake();
    wait_port("ramp", 1'b1, 10, "ramp request");
    wait_port("ramp", 1'b0, 10 * GRANT_DELAY, "grant");
    repeat (3) tick();
    upset();
    tick();
    if (!fault || !core_iso || core_clk_en || !pwr_sw_on)
      fail("unused code in CLOCK_WAIT not parked powered, isolated, clock off");
    repeat (2 * TIMEOUT) tick();
    clear_fault();
    expect_request(WAKE_LEVEL, "clock wake resumed after the clear");
    ceiling = level_t'(WAKE_LEVEL);
    expect_clock_after_grant("clock wake resumed after the clear");
  endtask

  // An unused state code parks the core in FAULT_ENTRY with the fault raised
  task automatic test_bad_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    #1;
    if (fault || !core_clk_en || core_iso) fail("core not active and clean after reset");

    $display("[%0t] state register set to the unused code %0d", $time, UNUSED_CODE);
    force u_dut.state_q = type (u_dut.state_q)'(UNUSED_CODE);
    @(posedge clk);
    #1;
    release u_dut.state_q;
    @(posedge clk);
    #1;
    if (u_dut.state_q != FAULT_ENTRY_CODE)
      fail($sformatf("state %0d after the unused code, expected FAULT_ENTRY", u_dut.state_q));
    if (!fault) fail("no idle fault after the unused code");
    if (!core_iso || core_clk_en || !pwr_sw_on) fail("core not parked powered, isolated and gated");

    repeat (20) @(posedge clk);
    #1;
    if (!fault || (u_dut.state_q != FAULT_ENTRY_CODE)) fail("fault or parked state not held");

    $display("[%0t] fault cleared", $time);
    fault_clr <= 1'b1;
    @(posedge clk);
    fault_clr <= 1'b0;
    @(posedge clk);
    #1;
    if (fault) fail("idle fault not cleared");
    if (u_dut.state_q != CLOCK_GATED_CODE)
      fail($sformatf("state %0d after the clear, expected CLOCK_GATED", u_dut.state_q));

    // Gated core, switch flop off
    power_on_reset(1'b0);
    if (pwr_sw_on || !core_iso || u_dut.state_q != POWER_GATED_CODE)
      fail("core not power gated after a reset with power good low");
    upset_gated("switch off", 1'b0);

    // Switch flop on with power good low
    power_on_reset(1'b1);
    pwr_good <= 1'b0;
    @(posedge clk);
    #1;
    if (!pwr_sw_on) fail("switch opened by a loss of power good");
    upset_gated("power good low", 1'b0);

    // Unused code held through a reset of the block alone
    power_on_reset(1'b0);
    $display("[%0t] unused code during a reset of the block alone", $time);
    force u_dut.state_q = type (u_dut.state_q)'(UNUSED_CODE);
    rst_n <= 1'b0;
    warm_rst <= 1'b1;
    @(posedge clk);
    #1;
    release u_dut.state_q;
    upset_gated("reset of the block alone", 1'b1);
  endtask

  // Watch the switch in every cycle of a gated case
  always @(posedge clk) if (pwr_sw_on) switch_seen <= 1'b1;

  task automatic power_on_reset(logic power);
    rst_n <= 1'b0;
    warm_rst <= 1'b0;
    pwr_good <= power;
    fault_clr <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    #1;
    if (fault) fail("idle fault after a power-on reset");
  endtask

  // Upset a gated core to the unused code; it must stay gated with the fault raised until a
  // clear, then wake only through a ramp request
  task automatic upset_gated(string what, bit in_reset);
    logic switch_was_on;
    $display("[%0t] %s: state register set to the unused code", $time, what);
    switch_was_on = pwr_sw_on;
    switch_seen   = 1'b0;
    if (!in_reset) begin
      force u_dut.state_q = type (u_dut.state_q)'(UNUSED_CODE);
      @(posedge clk);
      #1;
      release u_dut.state_q;
    end else begin
      repeat (3) @(posedge clk);
      #1;
      if (u_dut.state_q != UNUSED_CODE)
        fail("unused code not kept by the reset of the block alone");
      rst_n <= 1'b1;
      warm_rst <= 1'b0;
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    if (u_dut.state_q != POWER_GATED_CODE)
      fail($sformatf(
           "%s: state %0d after the unused code, expected POWER_GATED", what, u_dut.state_q));
    if (!fault) fail($sformatf("%s: no idle fault after the unused code", what));
    if (!core_iso || core_clk_en || ramp_req || pwr_sw_on)
      fail($sformatf("%s: core not isolated, gated and switched off", what));
    if (switch_was_on) switch_seen = 1'b0;

    $display("[%0t] %s: wake while faulted", $time, what);
    wake_event <= 1'b1;
    @(posedge clk);
    wake_event <= 1'b0;
    repeat (20) @(posedge clk);
    #1;
    if (!fault || (u_dut.state_q != POWER_GATED_CODE) || ramp_req)
      fail($sformatf("%s: faulted core left POWER_GATED", what));

    $display("[%0t] %s: fault cleared, then a wake", $time, what);
    fault_clr <= 1'b1;
    @(posedge clk);
    fault_clr  <= 1'b0;
    pwr_good   <= 1'b0;
    wake_event <= 1'b1;
    @(posedge clk);
    wake_event <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (fault) fail($sformatf("%s: idle fault not cleared", what));
    if ((u_dut.state_q != RAMP_POWER_CODE) || !ramp_req)
      fail($sformatf(
           "%s: state %0d after the wake, expected RAMP_POWER with a ramp request",
           what,
           u_dut.state_q
           ));
    repeat (10) @(posedge clk);
    #1;
    if (switch_seen) fail($sformatf("%s: power switch closed without a ramp grant", what));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bad_state";
    $display("[0] test %s", test_name);
    case (test_name)
      "bad_state": test_bad_state();
      "bad_state_wake": test_bad_state_wake();
      "fresh_wake": test_fresh_wake();
      "reset_wake": test_reset_wake();
      "clock_timeout": test_clock_timeout();
      "wait_timeouts": test_wait_timeouts();
      "crit_wake": test_crit_wake();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
