// Idle-state test cases

// Windows seen by the estimate checks, by their powered cycles
int unsigned windows_full;
int unsigned windows_partial;
int unsigned windows_gated;

initial begin
  windows_full = 0;
  windows_partial = 0;
  windows_gated = 0;
end

// Check the estimates of a set of cores after each of a number of commits
task automatic check_idle_windows(logic [NUM_CORES-1:0] cores, int unsigned count, string what);
  for (int k = 0; k < int'(count); k++) begin
    wait_window_phase(COMMIT_DELAY + 8);
    for (int c = 0; c < core_count; c++) begin
      if (!cores[c]) continue;
      check_idle_estimate(c, what, 1'b0);
      if (u_idle.last_powered[c] == 256) windows_full++;
      else if (u_idle.last_powered[c] == 0) windows_gated++;
      else windows_partial++;
    end
  end
endtask

// Every state and transition of one or two cores, with the estimate of their powered cycles
task automatic test_idle_cycle();
  localparam int unsigned WAKE_LEVEL = 3;
  localparam int unsigned FLOOR = 8;
  int unsigned cores[2];
  logic [NUM_CORES-1:0] pair;
  longint unsigned when;
  longint unsigned restart;
  longint unsigned start;
  bit lowered;

  cores[0] = 1;
  cores[1] = NUM_CORES - 3;
  pair = '0;
  foreach (cores[i]) pair[cores[i]] = 1'b1;
  set_equal_load(160);
  foreach (cores[i]) u_cores.set_load(cores[i], 0, 0, 0);
  idle_bring_up();
  foreach (cores[i]) check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, 15, "after reset");
  load_idle_bank();
  check_idle_windows(pair, 1, "active window");

  // Clock gating with the loop disabled
  $display("tb: cycle %0d clock gating of cores %0d and %0d", cycle, cores[0], cores[1]);
  start_trace(pair);
  when = cycle;
  idle_req = idle_req | pair;
  wait_cycles(100);
  idle_req = idle_req & ~pair;
  wait_cycles(40);
  foreach (cores[i]) begin
    check_idle_word(cores[i], IDLE_CLOCK_GATED, 1'b1, 0, "clock-gated");
    expect_change(1, msk_tb_idle_pkg::OUT_CLK_EN, 1'b0);
    check_trace(cores[i], when, "clock gating");
  end

  // Wake from clock gating, granted at the shortest ramp latency
  start_trace(pair);
  pulse_wake(pair, when);
  wait_idle_all(pair, msk_tb_idle_pkg::ST_ACTIVE, 200, "wake from clock gating");
  foreach (cores[i]) begin
    expect_change(IDLE_GRANT + 2, msk_tb_idle_pkg::OUT_CLK_EN, 1'b1);
    check_trace(cores[i], when, "wake from clock gating");
    check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, 0, "woken, wake hold set");
  end

  // Entry to power gating, with the 256-cycle count restarted once
  $display("tb: cycle %0d entry to power gating", cycle);
  start_trace(pair);
  raise_idle(pair);
  when = cycle;
  wait_cycles(150);
  idle_req = idle_req & ~pair;
  @(negedge clk);
  idle_req = idle_req | pair;
  restart  = cycle;
  wait_idle_all(pair, msk_tb_idle_pkg::ST_POWER_GATED, IDLE_GATE_LIMIT, "power gating");
  idle_req = idle_req & ~pair;
  foreach (cores[i]) begin
    expect_change(1, msk_tb_idle_pkg::OUT_CLK_EN, 1'b0);
    expect_entry(restart - when + 256);
    check_trace(cores[i], when, "entry to power gating");
    check_idle_word(cores[i], IDLE_POWER_GATED, 1'b0, 0, "power-gated");
  end
  check_idle_windows(pair, 3, "windows of the entry");

  // Wake from power gating
  start_trace(pair);
  pulse_wake(pair, when);
  wait_idle_all(pair, msk_tb_idle_pkg::ST_ACTIVE, 200, "wake from power gating");
  foreach (cores[i]) begin
    expect_power_wake(IDLE_GRANT + 1);
    check_trace(cores[i], when, "wake from power gating");
    check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, 0, "woken from power gating");
  end
  check_idle_windows(pair, 3, "windows of the wake");
  foreach (cores[i]) check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, 15, "after a full active window");
  $display("tb: estimate windows compared: %0d full, %0d partly powered, %0d gated", windows_full,
           windows_partial, windows_gated);
  if (windows_full < 2 || windows_partial < 2 || windows_gated < 1) begin
    report_error("estimate windows do not include full, partly powered and gated ones");
  end

  // The same cycle with the loop running and a wake level
  idle_enable_loop();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  foreach (cores[i]) set_core_limits(cores[i], FLOOR, 15);
  wait_periods(6);
  foreach (cores[i]) begin
    if (u_clkgen.level[cores[i]] < FLOOR) begin
      report_error(
          $sformatf(
          "core %0d at level %0d below its floor %0d", cores[i], u_clkgen.level[cores[i]], FLOOR));
    end
  end

  // A clock-gated core is lowered to the wake level
  clock_gate(pair);
  start = cycle;
  do begin
    @(negedge clk);
    lowered = 1'b1;
    foreach (cores[i]) if (u_clkgen.level[cores[i]] > WAKE_LEVEL) lowered = 1'b0;
  end while (!lowered && cycle - start < 4000);
  if (!lowered) report_error("clock-gated cores not lowered to the wake level");
  else $display("tb: cycle %0d clock-gated cores lowered to the wake level", cycle);
  foreach (cores[i]) check_idle_word(cores[i], IDLE_CLOCK_GATED, 1'b1, WAKE_LEVEL, "clock-gated");
  pulse_wake(pair, when);
  wait_idle_all(pair, msk_tb_idle_pkg::ST_ACTIVE, u_idle.grant_limit + 100, "wake with the loop");
  foreach (cores[i])
    check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, WAKE_LEVEL, "woken with the loop");

  // The wake hold ends after a full active window and the floor applies again
  wait_windows(3);
  start = cycle;
  do begin
    @(negedge clk);
    lowered = 1'b0;
    foreach (cores[i]) if (u_clkgen.level[cores[i]] < FLOOR) lowered = 1'b1;
  end while (lowered && cycle - start < 4000);
  if (lowered) report_error("woken cores not back at their floor after the wake hold");
  foreach (cores[i]) check_idle_word(cores[i], IDLE_ACTIVE, 1'b1, 15, "wake hold over");

  // A power-gated core is lowered to level 0, then woken at the wake level
  power_gate(pair);
  start = cycle;
  do begin
    @(negedge clk);
    lowered = 1'b1;
    foreach (cores[i]) if (u_clkgen.level[cores[i]] != 0) lowered = 1'b0;
  end while (!lowered && cycle - start < 4000);
  if (!lowered) report_error("power-gated cores not lowered to level 0");
  foreach (cores[i])
    check_idle_word(cores[i], IDLE_POWER_GATED, 1'b0, 0, "power-gated with the loop");
  pulse_wake(pair, when);
  wait_idle_all(pair, msk_tb_idle_pkg::ST_ACTIVE, u_idle.grant_limit + 100,
                "power wake with the loop");
  foreach (cores[i]) begin
    if (u_clkgen.level[cores[i]] > WAKE_LEVEL) begin
      report_error(
          $sformatf(
          "core %0d woke at level %0d above the wake level", cores[i], u_clkgen.level[cores[i]]));
    end
  end
  wait_windows(3);

  require(msk_tb_idle_pkg::ST_ACTIVE, msk_tb_idle_pkg::ST_CLOCK_GATED);
  require(msk_tb_idle_pkg::ST_CLOCK_GATED, msk_tb_idle_pkg::ST_WAKE_CLOCK);
  require(msk_tb_idle_pkg::ST_WAKE_CLOCK, msk_tb_idle_pkg::ST_ACTIVE);
  require(msk_tb_idle_pkg::ST_CLOCK_GATED, msk_tb_idle_pkg::ST_ISO_ON);
  require(msk_tb_idle_pkg::ST_ISO_ON, msk_tb_idle_pkg::ST_SAVE);
  require(msk_tb_idle_pkg::ST_SAVE, msk_tb_idle_pkg::ST_SAVE_RELEASE);
  require(msk_tb_idle_pkg::ST_SAVE_RELEASE, msk_tb_idle_pkg::ST_SWITCH_OFF);
  require(msk_tb_idle_pkg::ST_SWITCH_OFF, msk_tb_idle_pkg::ST_POWER_GATED);
  require(msk_tb_idle_pkg::ST_POWER_GATED, msk_tb_idle_pkg::ST_RAMP_POWER);
  require(msk_tb_idle_pkg::ST_RAMP_POWER, msk_tb_idle_pkg::ST_SWITCH_ON);
  require(msk_tb_idle_pkg::ST_SWITCH_ON, msk_tb_idle_pkg::ST_RESTORE);
  require(msk_tb_idle_pkg::ST_RESTORE, msk_tb_idle_pkg::ST_RESTORE_RELEASE);
  require(msk_tb_idle_pkg::ST_RESTORE_RELEASE, msk_tb_idle_pkg::ST_CLOCK_WAIT);
  require(msk_tb_idle_pkg::ST_CLOCK_WAIT, msk_tb_idle_pkg::ST_ACTIVE);
  check_transitions("idle_cycle");
endtask

// Grants of one rail whose requests all rise in one cycle, by the ramp chapter's
// rules, with a full bucket and no slot in use then. Tokens and slots in use are
// kept for every cycle from the request.
longint unsigned wake_grant[$];
longint unsigned wake_tokens[$];
int unsigned wake_active[$];

function automatic void predict_wake_grants(longint unsigned request, int unsigned count,
                                            int unsigned step);
  longint unsigned tokens;
  longint unsigned charge;
  longint unsigned free_at[$];
  longint unsigned last_decision;
  longint unsigned t;
  int unsigned active;
  int unsigned slots;
  bit decided;

  wake_grant.delete();
  wake_tokens.delete();
  wake_active.delete();
  slots = (ramp_max == 0) ? 1 : ramp_max;
  tokens = ramp_size;
  last_decision = 0;
  decided = 1'b0;
  t = request;
  while ((wake_grant.size() < count || t <= last_decision + 2 * 3 + ramp_time) &&
         t < request + 400000) begin
    active = 0;
    foreach (free_at[i]) if (t < free_at[i] && t + ramp_time >= free_at[i]) active++;
    wake_tokens.push_back(tokens);
    wake_active.push_back(active);

    // Decide from the first candidate cycle, except in the two cycles after a grant
    if (t >= request + 2 && (!decided || t > last_decision + 2)) begin
      if (wake_grant.size() < count && active < slots && (step <= tokens || tokens >= ramp_size))
      begin
        wake_grant.push_back(t + RAMP_PIPE);
        last_decision = t;
        decided = 1'b1;
        if (ramp_time != 0) free_at.push_back(t + RAMP_SLOT_GAP + ramp_time);
      end
    end

    // Charge at the end of the cycle two after the decision, then refill
    charge = (decided && t == last_decision + 2) ? ((step < tokens) ? step : tokens) : 0;
    tokens = tokens - charge + ramp_rate;
    if (tokens > ramp_size) tokens = ramp_size;
    t++;
  end
endfunction

// Tokens and slots of the predicted rail in a cycle
function automatic longint unsigned wake_tokens_at(longint unsigned request, longint unsigned when);
  if (when < request) return ramp_size;
  if (when - request >= wake_tokens.size()) return wake_tokens[$];
  return wake_tokens[when-request];
endfunction

function automatic int unsigned wake_active_at(longint unsigned request, longint unsigned when);
  if (when < request || when - request >= wake_active.size()) return 0;
  return wake_active[when-request];
endfunction

// Grants of the power wakes of one rail seen since a request cycle, in grant order
task automatic rail_wake_grants(int unsigned rail, longint unsigned request,
                                output longint unsigned cycles[$], output int unsigned cores[$]);
  longint unsigned g;
  int unsigned c;
  cycles.delete();
  cores.delete();
  foreach (u_idle.grant_cycle[i]) begin
    if (u_idle.grant_request[i] != request || u_idle.grant_core[i] / 8 != rail) continue;
    g = u_idle.grant_cycle[i];
    c = u_idle.grant_core[i];
    cycles.push_back(g);
    cores.push_back(c);
  end
  for (int i = 1; i < cycles.size(); i++) begin
    for (int j = i; j > 0 && cycles[j] < cycles[j-1]; j--) begin
      g = cycles[j];
      cycles[j] = cycles[j-1];
      cycles[j-1] = g;
      c = cores[j];
      cores[j] = cores[j-1];
      cores[j-1] = c;
    end
  end
endtask

// Slots held by the seen grants of a rail never exceed the limit
function automatic void check_wake_slots(longint unsigned cycles[$], int unsigned rail,
                                         string what);
  int unsigned held;
  int unsigned slots;
  slots = (ramp_max == 0) ? 1 : ramp_max;
  if (ramp_time == 0) return;
  foreach (cycles[i]) begin
    held = 0;
    foreach (cycles[j]) if (cycles[j] <= cycles[i] && cycles[i] < cycles[j] + ramp_time) held++;
    if (held > slots) begin
      report_error($sformatf(
                   "%s: rail %0d has %0d wakes ramping in cycle %0d, limit %0d",
                   what,
                   rail,
                   held,
                   cycles[i],
                   slots
                   ));
    end
  end
endfunction

// All cores gated, then all woken at once: staggering, bucket, bound and the wake-level cap
task automatic test_wake_all();
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_TIME = 30;
  localparam int unsigned SIZE = 32'h30000;
  localparam int unsigned RATE = 32'h800;
  localparam int unsigned STEP = 32'h1000;
  localparam int unsigned WAKE_LEVEL = 2;
  localparam int unsigned WAKE_SETTLE_PERIODS = 50;
  logic [NUM_CORES-1:0] all_cores;
  longint unsigned hold_end;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  longint unsigned poll_cycle[$];
  logic [31:0] poll_tokens[$];
  logic [31:0] poll_state[$];
  longint unsigned cycles[$];
  int unsigned cores[$];
  longint unsigned when;
  longint unsigned request;
  longint unsigned longest;
  int unsigned bound;
  int unsigned step;
  int unsigned expected_core;
  real cap_watts;
  real average;
  real peak;
  int unsigned over;
  bit done;

  all_cores = '1;
  set_equal_load(160);
  idle_bring_up();
  program_ramp(SLOTS, SLOT_TIME, SIZE, RATE, STEP);
  bound = ramp_bound();
  u_idle.grant_limit = bound;
  step = ramp_steps[TOP_LEVEL];

  // Gate every core, then wake all of them in one cycle
  power_gate(all_cores);
  check_idle_word(0, IDLE_POWER_GATED, 1'b0, 0, "every core gated");
  wait_cycles(50);
  pulse_wake(all_cores, when);
  request = when + 1;
  $display("tb: cycle %0d every core woken, grant bound %0d cycles", when, bound);

  // Read rail 0's tokens and slots while the wakes are granted
  addrs = new[2];
  addrs[0] = rail_reg(0, RAMP_TOKENS);
  addrs[1] = rail_reg(0, RAMP_STATE);
  do begin
    u_apb.read_burst(addrs, data, sampled);
    poll_cycle.push_back(sampled[0]);
    poll_tokens.push_back(data[0]);
    poll_cycle.push_back(sampled[1]);
    poll_state.push_back(data[1]);
    done = 1'b1;
    for (int c = 0; c < core_count; c++)
    if (u_idle.state[c] != msk_tb_idle_pkg::ST_ACTIVE) done = 1'b0;
  end while (!done && cycle < request + bound + 200);
  wait_idle_all(all_cores, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake of every core");

  // Grants of every rail against the limiter rules
  predict_wake_grants(request, 8, step);
  longest = wake_grant[$] - request;
  for (int r = 0; r < NUM_RAILS; r++) begin
    rail_wake_grants(r, request, cycles, cores);
    if (cycles.size() != 8) begin
      report_error($sformatf("rail %0d: %0d wake grants seen, expected 8", r, cycles.size()));
      continue;
    end
    check_wake_slots(cycles, r, "wake_all");
    foreach (cycles[i]) begin
      expected_core = 8 * r + i;
      if (cores[i] != expected_core || cycles[i] != wake_grant[i]) begin
        report_error($sformatf(
                     "rail %0d: grant %0d to core %0d at request + %0d, expected core %0d at request + %0d",
                     r,
                     i,
                     cores[i],
                     cycles[i] - request,
                     expected_core,
                     wake_grant[i] - request
                     ));
      end
      if (cycles[i] > request + bound) begin
        report_error($sformatf(
                     "rail %0d: core %0d granted %0d cycles after its request, bound %0d",
                     r,
                     cores[i],
                     cycles[i] - request,
                     bound
                     ));
      end
      if (u_idle.clock_on_cycle[cores[i]] != cycles[i] + 1 + IDLE_POWER_WAKE) begin
        report_error($sformatf(
                     "core %0d running %0d cycles after its grant, expected %0d",
                     cores[i],
                     u_idle.clock_on_cycle[cores[i]] - cycles[i],
                     1 + IDLE_POWER_WAKE
                     ));
      end
    end
    $display(
        "tb: rail %0d wake grants from request + %0d to request + %0d, last core running at request + %0d",
        r, cycles[0] - request, cycles[$] - request, u_idle.clock_on_cycle[cores[$]] - request);
  end

  // Tokens and slots read during the wakes
  foreach (poll_tokens[i]) begin
    if (poll_tokens[i][26:0] != wake_tokens_at(request, poll_cycle[2*i])) begin
      report_error($sformatf(
                   "RAMP_TOKENS[0] at request + %0d reads 0x%0h, expected 0x%0h",
                   poll_cycle[2*i] - request,
                   poll_tokens[i][26:0],
                   wake_tokens_at(
                       request, poll_cycle[2*i]
                   )
                   ));
    end
    if (poll_state[i][11:8] != wake_active_at(
            request, poll_cycle[2*i+1]
        ) || poll_state[i][11:8] > SLOTS) begin
      report_error($sformatf(
                   "RAMP_STATE[0] at request + %0d has %0d slots in use, expected %0d",
                   poll_cycle[2*i+1] - request,
                   poll_state[i][11:8],
                   wake_active_at(
                       request, poll_cycle[2*i+1]
                   )
                   ));
    end
  end
  $display("tb: %0d token and slot reads of rail 0 compared", poll_tokens.size());

  // Longest wait and the refilled bucket
  wait_cycles(SIZE / RATE + SLOT_TIME + 20);
  for (int r = 0; r < NUM_RAILS; r++) begin
    u_apb.read_check(rail_reg(r, RAMP_STATE), 32'(longest) << 16, 32'hFFFF_0F1F, $sformatf(
                     "RAMP_STATE[%0d] after the wakes", r));
    u_apb.read_check(rail_reg(r, RAMP_TOKENS), SIZE, 32'h07FF_FFFF, $sformatf(
                     "RAMP_TOKENS[%0d] after the refill", r));
  end

  // With the loop running, the wake level caps every woken core
  set_equal_load(200);
  idle_bring_up();
  load_bank(BANK_CHAR);
  idle_enable_loop();
  measure_full_power();
  cap_watts = 0.6 * full_watts;
  set_pkg_cap(cap_watts);
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  program_ramp(SLOTS, SLOT_TIME, SIZE, RATE, STEP);
  u_idle.grant_limit = 2 * ramp_bound();
  wait_periods(10);
  power_gate(all_cores);
  wait_periods(4);
  pulse_wake(all_cores, when);
  request = when + 1;
  wait_idle_all(all_cores, msk_tb_idle_pkg::ST_ACTIVE, 4 * bound,
                "wake of every core with the loop");
  for (int r = 0; r < NUM_RAILS; r++) begin
    rail_wake_grants(r, request, cycles, cores);
    check_wake_slots(cycles, r, "wake_all with the loop");
  end

  // Find the cycle in which the last wake hold ends
  do begin
    done = 1'b1;
    for (int c = 0; c < core_count; c++) if (u_idle.hold[c]) done = 1'b0;
    if (!done) @(negedge clk);
  end while (!done && cycle < request + 8 * WINDOW_CYCLES);
  if (!done) report_error("wake_all: a wake hold did not end within 8 windows");
  hold_end = cycle;
  check_idle_word(0, IDLE_ACTIVE, 1'b1, 15, "wake hold ended");
  $display("tb: cycle %0d every wake hold ended, %0d cycles after the wake", hold_end,
           hold_end - request);
  while (cycle < hold_end + WAKE_SETTLE_PERIODS * PERIOD_CYCLES) @(negedge clk);
  peak = 0.0;
  over = 0;
  for (int p = 0; p < 24; p++) begin
    average = average_power(request + longint'(p) * PERIOD_CYCLES, PERIOD_CYCLES);
    $display("wake_all: period %0d after the wake, package power %.2f W", p, average);
    if (average > peak) peak = average;
    if (average > 1.03 * cap_watts) over++;
  end
  $display(
      "wake_all: cap %.2f W, highest period average after the wake %.2f W, overshoot %.2f %%, %0d of 24 periods more than 3 %% above the cap",
      cap_watts, peak, 100.0 * (peak - cap_watts) / cap_watts, over);

  // From the end of the hold, at most 3 % over the cap and within 1 % in 40 periods
  measure_step(cap_watts, 0.0, hold_end, WAKE_SETTLE_PERIODS, "wake_all after the wake hold");
  check_transitions("wake_all");
endtask

// Reset of the block alone with gated cores beside a running one
task automatic test_reset_gated();
  localparam int unsigned SLOT_TIME = 20;
  localparam int unsigned STEP = 32'h1000;
  logic [NUM_CORES-1:0] gated;
  logic [NUM_CORES-1:0] switch_before;
  logic [31:0] word;
  longint unsigned cycles[$];
  int unsigned cores[$];
  longint unsigned when;
  longint unsigned request;
  longint unsigned restores[NUM_CORES];
  int unsigned bound;

  gated = '0;
  for (int c = 1; c < 8; c++) gated[c] = 1'b1;
  set_equal_load(160);
  idle_bring_up();
  power_gate(gated);
  wait_cycles(50);

  // Reset with cores 1 to 7 gated and core 0 running
  $display("tb: cycle %0d reset of the block with cores 1 to 7 gated", cycle);
  switch_before = pwr_sw_on;
  rst_n = 1'b0;
  repeat (8) begin
    @(negedge clk);
    if ((pwr_sw_on & ~switch_before) != '0) begin
      report_error($sformatf("power switch closed during reset: 0x%0h", pwr_sw_on & ~switch_before
                   ));
    end
    if ((pwr_sw_on & gated) != '0 || (~core_iso & gated) != '0 || (core_clk_en & gated) != '0) begin
      report_error("a gated core is powered, not isolated or clocked during reset");
    end
    if (!core_clk_en[0] || !pwr_sw_on[0] || core_iso[0])
      report_error("core 0 stopped during reset");
    switch_before = pwr_sw_on;
  end
  rst_n = 1'b1;
  $display("tb: reset released at cycle %0d", cycle);

  // A read in the first cycle after reset, then the gated cores stay gated
  check_idle_word(1, IDLE_POWER_GATED, 1'b0, 0, "first cycle after reset");
  check_idle_word(0, IDLE_ACTIVE, 1'b1, 15, "running core after reset");
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  for (int c = 0; c < 8; c++) restores[c] = u_idle_dev.restores[c];
  switch_before = pwr_sw_on;
  repeat (200) begin
    @(negedge clk);
    if ((pwr_sw_on & gated) != '0) report_error("a gated core powered after reset without a wake");
    if (!core_clk_en[0]) report_error("core 0 stopped after reset");
  end
  for (int c = 1; c < 8; c++) begin
    if (u_idle.state[c] != msk_tb_idle_pkg::ST_POWER_GATED) begin
      report_error($sformatf("core %0d in %s after reset", c, u_idle.state[c].name()));
    end
  end

  // Wake the gated cores together, one slot at a time
  program_ramp(1, SLOT_TIME, 32'h7FF_FFFF, 32'hFF_FFFF, STEP);
  bound = ramp_bound();
  u_idle.grant_limit = bound;
  pulse_wake(gated, when);
  request = when + 1;
  repeat (bound + 60) begin
    @(negedge clk);
    if (!core_clk_en[0]) report_error("core 0 stopped during the wakes");
  end
  wait_idle_all(gated, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake after reset");
  predict_wake_grants(request, 7, ramp_steps[TOP_LEVEL]);
  rail_wake_grants(0, request, cycles, cores);
  if (cycles.size() != 7)
    report_error($sformatf("%0d wake grants after reset, expected 7", cycles.size()));
  foreach (cycles[i]) begin
    if (i >= 7) break;
    if (cores[i] != i + 1 || cycles[i] != wake_grant[i]) begin
      report_error($sformatf(
                   "grant %0d to core %0d at request + %0d, expected core %0d at request + %0d",
                   i,
                   cores[i],
                   cycles[i] - request,
                   i + 1,
                   wake_grant[i] - request
                   ));
    end
    if (i > 0 && cycles[i] < cycles[i-1] + SLOT_TIME) begin
      report_error($sformatf(
                   "cores %0d and %0d switched on %0d cycles apart with one slot of %0d",
                   cores[i-1],
                   cores[i],
                   cycles[i] - cycles[i-1],
                   SLOT_TIME
                   ));
    end
    if (cycles[i] > request + bound)
      report_error($sformatf("core %0d granted after the bound", cores[i]));
  end
  check_wake_slots(cycles, 0, "reset_gated");
  for (int c = 1; c < 8; c++) begin
    if (u_idle_dev.restores[c] != restores[c] + 1) begin
      report_error($sformatf("core %0d woke without a retention restore", c));
    end
  end
  $display("tb: cores 1 to 7 switched on from request + %0d to request + %0d", cycles[0] - request,
           cycles[$] - request);
  read_idle(7, word);
  require(msk_tb_idle_pkg::ST_POWER_GATED, msk_tb_idle_pkg::ST_RAMP_POWER);
  check_transitions("reset_gated");
endtask

// Clock-gated cores above the wake level, and a faulted clock channel
task automatic test_wake_clock_gated();
  localparam int unsigned WAKE_LEVEL = 2;
  localparam int unsigned HIGH = 12;
  localparam int unsigned SLOW = 2 * SEQ_CLK_TIMEOUT / 3;
  localparam int unsigned SIZE = 32'h7FF_FFFF;
  localparam int unsigned STEP = 32'h1000;
  logic [NUM_CORES-1:0] gated;
  logic [NUM_CORES-1:0] faulted;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  logic [31:0] word;
  longint unsigned when;
  longint unsigned start;
  longint unsigned lowered_at;
  longint unsigned grant;
  longint unsigned charge;
  bit ready;

  gated = '0;
  for (int c = 1; c < 8; c++) gated[c] = 1'b1;
  set_equal_load(160);
  idle_bring_up();
  load_bank(BANK_CHAR);
  idle_enable_loop();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  for (int c = 0; c < 8; c++) set_core_limits(c, HIGH, HIGH);
  start = cycle;
  do begin
    wait_cycles(16);
    ready = 1'b1;
    for (int c = 0; c < 8; c++) if (u_clkgen.level[c] != HIGH || clkgen_req[c]) ready = 1'b0;
  end while (!ready && cycle - start < 20000);
  if (!ready) report_error($sformatf("rail 0 cores not at level %0d", HIGH));
  $display("tb: cycle %0d rail 0 at level %0d", cycle, HIGH);

  // Wake seven clock-gated cores while core 1 is still being lowered
  u_clkgen.relock[1] = SLOW;
  clock_gate(gated);
  wait (clkgen_req[1]);
  wait_cycles(SLOW / 3);
  if (u_clkgen.level[1] != HIGH) report_error("core 1 lowered before the wake");
  check_idle_word(1, IDLE_CLOCK_GATED, 1'b1, WAKE_LEVEL, "clock-gated above the wake level");
  pulse_wake(gated, when);
  $display("tb: cycle %0d cores 1 to 7 woken, core 1 at level %0d", when, u_clkgen.level[1]);
  wait_cycles(20);
  check_idle_word(1, IDLE_TRANSITION, 1'b1, WAKE_LEVEL, "waiting for its clock to be lowered");
  lowered_at = 0;
  start = cycle;
  while (u_idle.state[1] != msk_tb_idle_pkg::ST_ACTIVE && cycle - start < 4 * SLOW) begin
    @(negedge clk);
    if (lowered_at == 0 && u_clkgen.level[1] <= WAKE_LEVEL) lowered_at = cycle;
    if (core_clk_en[1] && u_clkgen.level[1] > WAKE_LEVEL) begin
      report_error($sformatf("core 1 clocked at level %0d above the wake level", u_clkgen.level[1]
                   ));
    end
  end
  wait_idle_all(gated, msk_tb_idle_pkg::ST_ACTIVE, 200, "wake of rail 0");
  if (lowered_at == 0) begin
    report_error("core 1 never lowered to the wake level");
  end else begin
    $display("tb: core 1 lowered at wake + %0d, clock enabled at wake + %0d", lowered_at - when,
             u_idle.clock_on_cycle[1] - when);
    if (u_idle.clock_on_cycle[1] <= lowered_at || u_idle.clock_on_cycle[1] > lowered_at + 8) begin
      report_error($sformatf(
                   "core 1 clock enabled %0d cycles after its generator was lowered",
                   longint'(u_idle.clock_on_cycle[1]) - longint'(lowered_at)
                   ));
    end
  end
  for (int c = 2; c < 8; c++) begin
    if (u_idle.clock_on_cycle[c] < when + IDLE_GRANT + 2) begin
      report_error($sformatf("core %0d clock enabled before its grant", c));
    end
  end
  u_clkgen.relock[1] = CLKGEN_RELOCK;

  // Let the wake hold end and the rail return to its level
  wait_windows(3);
  start = cycle;
  do begin
    wait_cycles(16);
    ready = 1'b1;
    for (int c = 0; c < 8; c++) if (u_clkgen.level[c] != HIGH || clkgen_req[c]) ready = 1'b0;
  end while (!ready && cycle - start < 20000);
  if (!ready) report_error($sformatf("rail 0 cores not back at level %0d", HIGH));

  // A core whose clock channel faulted while gated wakes charged at its ceiling
  program_ramp(8, 0, SIZE, 1, STEP);
  u_clkgen.mode[4] = DEV_NEVER_ACK;
  clock_gate(one_core(4));
  faulted = '0;
  start   = cycle;
  do begin
    wait_cycles(50);
    u_apb.read(REG_CLK_TIMEOUT, word);
  end while (!word[4] && cycle - start < 4 * SEQ_CLK_TIMEOUT);
  if (!word[4]) report_error("core 4 clock channel did not time out");
  u_apb.read_check(rail_reg(0, RAMP_TOKENS), SIZE, 32'h07FF_FFFF, "RAMP_TOKENS[0] before the wake");
  pulse_wake(one_core(4), when);
  wait_idle_state(4, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake of the faulted core");
  if (u_idle.clock_on_cycle[4] != when + IDLE_GRANT + 2) begin
    report_error($sformatf(
                 "faulted core clock enabled at wake + %0d, expected %0d",
                 u_idle.clock_on_cycle[4] - when,
                 IDLE_GRANT + 2
                 ));
  end
  if (u_clkgen.level[4] != HIGH) begin
    report_error($sformatf(
                 "faulted core runs at level %0d, expected its ceiling %0d", u_clkgen.level[4], HIGH
                 ));
  end
  addrs = new[1];
  addrs[0] = rail_reg(0, RAMP_TOKENS);
  u_apb.read_burst(addrs, data, sampled);
  grant = u_idle.clock_on_cycle[4] - 2;

  // Charged at the end of the grant cycle, then refilled by one token a cycle
  charge = longint'(SIZE) + (sampled[0] - grant) - data[0][26:0];
  $display("tb: faulted core charged 0x%0h, step of level %0d is 0x%0h", charge, HIGH,
           ramp_steps[HIGH]);
  if (charge != ramp_steps[HIGH]) begin
    report_error($sformatf(
                 "faulted core charged 0x%0h, expected the step of its ceiling 0x%0h",
                 charge,
                 ramp_steps[HIGH]
                 ));
  end

  // Clear the fault and let the channel answer again
  u_clkgen.mode[4] = DEV_NORMAL;
  wait_cycles(SEQ_CLK_TIMEOUT);
  clear_device_faults();
  wait_windows(3);
  require(msk_tb_idle_pkg::ST_WAKE_CLOCK, msk_tb_idle_pkg::ST_ACTIVE);
  check_transitions("wake_clock_gated");
endtask

// Check a core's ports against the safe side of a failed step
function automatic void check_safe_side(int unsigned core, bit switch_on, string what);
  if (core_clk_en[core] || !core_iso[core] || pwr_sw_on[core] != switch_on || ret_save[core] ||
      ret_restore[core]) begin
    report_error($sformatf(
                 "%s: core %0d ports clk_en %0d iso %0d switch %0d save %0d restore %0d",
                 what,
                 core,
                 core_clk_en[core],
                 core_iso[core],
                 pwr_sw_on[core],
                 ret_save[core],
                 ret_restore[core]
                 ));
  end
endfunction

// Clear the idle fault of one core over APB
task automatic clear_idle_fault(int unsigned core);
  u_apb.write(REG_IDLE_FAULT + 16'(4 * (core / 32)), 32'(1) << (core % 32));
endtask

// A timeout on each acknowledge, its fault and its clear
task automatic test_idle_timeout();
  localparam int unsigned TIMEOUT = 40;
  logic [NUM_CORES-1:0] faults;
  logic [31:0] word;
  longint unsigned when;
  longint unsigned last;
  longint unsigned saves;

  set_equal_load(160);
  idle_bring_up();
  u_apb.write(REG_IDLE_TIMEOUT, TIMEOUT);
  u_apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_IDLE_FAULT);
  wait_cycles(4);
  faults = '0;
  check_idle_faults(faults, "before the faults");

  // Entry waits: save acknowledge high at the entry, never raised, never dropped
  u_idle_dev.force_ack(0, 1'b0, 1'b1);
  u_idle_dev.mode[1][msk_tb_idle_pkg::SAVE_RISE] = DEV_NEVER_ACK;
  u_idle_dev.mode[2][msk_tb_idle_pkg::SAVE_FALL] = DEV_NEVER_ACK;
  u_idle_dev.mode[3][msk_tb_idle_pkg::POWER_OFF] = DEV_NEVER_ACK;
  raise_idle(4'b1111);
  wait_idle_state(0, msk_tb_idle_pkg::ST_FAULT_ENTRY, IDLE_GATE_LIMIT, "ISO_ON timeout");
  wait_idle_state(1, msk_tb_idle_pkg::ST_FAULT_ENTRY, IDLE_GATE_LIMIT, "SAVE timeout");
  wait_idle_state(2, msk_tb_idle_pkg::ST_FAULT_ENTRY, IDLE_GATE_LIMIT, "SAVE_RELEASE timeout");
  wait_idle_state(3, msk_tb_idle_pkg::ST_POWER_GATED, IDLE_GATE_LIMIT, "SWITCH_OFF timeout");
  idle_req = '0;
  wait_cycles(4);
  for (int c = 0; c < 3; c++) check_safe_side(c, 1'b1, "entry timeout");
  check_safe_side(3, 1'b0, "switch-off timeout");
  faults[3:0] = 4'b1111;
  check_idle_faults(faults, "after the entry timeouts");
  for (int c = 0; c < 4; c++)
    check_idle_word(c, c == 3 ? IDLE_POWER_GATED : IDLE_TRANSITION, c == 3 ? 1'b0 : 1'b1,
                    c == 3 ? 0 : 0, "after an entry timeout");

  // Wake waits: power good never raised, restore never acknowledged, never dropped
  power_gate(3'b111 << 4);
  u_idle_dev.mode[4][msk_tb_idle_pkg::POWER_ON] = DEV_NEVER_ACK;
  u_idle_dev.mode[5][msk_tb_idle_pkg::RESTORE_RISE] = DEV_NEVER_ACK;
  u_idle_dev.mode[6][msk_tb_idle_pkg::RESTORE_FALL] = DEV_NEVER_ACK;
  pulse_wake(3'b111 << 4, when);
  for (int c = 4; c < 7; c++) begin
    wait_idle_state(c, msk_tb_idle_pkg::ST_FAULT_WAKE, u_idle.grant_limit + 4 * TIMEOUT,
                    "wake timeout");
  end
  wait_cycles(4);
  for (int c = 4; c < 7; c++) check_safe_side(c, 1'b1, "wake timeout");
  faults[6:4] = 3'b111;
  check_idle_faults(faults, "after the wake timeouts");

  // A wake event to a faulted power-gated core waits for the clear
  u_idle_dev.set_normal(3);
  pulse_wake(one_core(3), when);
  wait_cycles(100);
  if (u_idle.state[3] != msk_tb_idle_pkg::ST_POWER_GATED || pwr_sw_on[3]) begin
    report_error("faulted power-gated core woke before its clear");
  end

  // Clear every fault: entry faults return to clock gating, wake faults retry
  u_idle_dev.force_ack(0, 1'b0, 1'b0);
  for (int c = 0; c < 7; c++) u_idle_dev.set_normal(c);
  wait_cycles(4 * IDLE_DELAY);
  for (int c = 0; c < 7; c++) begin
    clear_idle_fault(c);
    faults[c] = 1'b0;
    wait_cycles(2);
    check_idle_faults(faults, $sformatf("after the clear of core %0d", c));
  end
  wait_idle_all(3'b111, msk_tb_idle_pkg::ST_CLOCK_GATED, 20, "entry fault clear");
  wait_idle_all(7'b1111000, msk_tb_idle_pkg::ST_ACTIVE, u_idle.grant_limit + 100,
                "wake fault clear");
  pulse_wake(3'b111, when);
  wait_idle_all(3'b111, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake after the entry faults");

  // A fault set in the cycle of its clear stays set
  u_idle_dev.mode[7][msk_tb_idle_pkg::RESTORE_RISE] = DEV_NEVER_ACK;
  power_gate(one_core(7));
  pulse_wake(one_core(7), when);
  wait_idle_state(7, msk_tb_idle_pkg::ST_RESTORE, u_idle.grant_limit + 100, "restore of core 7");
  last = u_idle.state_start[7] + TIMEOUT - 1;
  while (cycle < last - 1) @(negedge clk);
  clear_idle_fault(7);
  wait_cycles(2);
  if (u_idle.state[7] != msk_tb_idle_pkg::ST_FAULT_WAKE) begin
    report_error($sformatf("core 7 in %s after its restore timeout", u_idle.state[7].name()));
  end
  faults[7] = 1'b1;
  check_idle_faults(faults, "after a clear in the timeout cycle");
  u_idle_dev.set_normal(7);
  clear_idle_fault(7);
  faults[7] = 1'b0;
  wait_idle_state(7, msk_tb_idle_pkg::ST_ACTIVE, 100, "retry of core 7");
  check_idle_faults(faults, "after every clear");

  // Answers that come after their timeout are ignored until the clear
  u_idle_dev.mode[8][msk_tb_idle_pkg::SAVE_RISE] = DEV_LATE_ACK;
  raise_idle(one_core(8));
  wait_idle_state(8, msk_tb_idle_pkg::ST_FAULT_ENTRY, IDLE_GATE_LIMIT,
                  "SAVE timeout before a late acknowledge");
  idle_req[8] = 1'b0;
  power_gate(one_core(9));
  u_idle_dev.mode[9][msk_tb_idle_pkg::POWER_ON] = DEV_LATE_ACK;
  pulse_wake(one_core(9), when);
  wait_idle_state(9, msk_tb_idle_pkg::ST_FAULT_WAKE, u_idle.grant_limit + 4 * TIMEOUT,
                  "SWITCH_ON timeout before a late power good");
  faults[8] = 1'b1;
  faults[9] = 1'b1;
  saves = u_idle_dev.saves[8];
  wait_cycles(u_idle_dev.late_latency + 8 * IDLE_DELAY);
  if (u_idle_dev.saves[8] != saves + 1 || ret_save_ack[8] || !pwr_good[9]) begin
    report_error("late answers of cores 8 and 9 did not come");
  end
  if (u_idle.state[8] != msk_tb_idle_pkg::ST_FAULT_ENTRY ||
      u_idle.state[9] != msk_tb_idle_pkg::ST_FAULT_WAKE) begin
    report_error("a late answer moved a faulted core");
  end
  check_idle_faults(faults, "after the late answers");
  u_idle_dev.set_normal(8);
  u_idle_dev.set_normal(9);
  clear_idle_fault(8);
  clear_idle_fault(9);
  faults[8] = 1'b0;
  faults[9] = 1'b0;
  wait_idle_state(9, msk_tb_idle_pkg::ST_ACTIVE, 100, "retry after a late power good");
  wait_idle_state(8, msk_tb_idle_pkg::ST_CLOCK_GATED, 10, "clear after a late save acknowledge");
  pulse_wake(one_core(8), when);
  wait_idle_state(8, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake after a late save acknowledge");
  check_idle_faults(faults, "after the late answers were cleared");
  if (u_idle_dev.losses != 0)
    report_error($sformatf("%0d domains switched off unsaved", u_idle_dev.losses));

  require(msk_tb_idle_pkg::ST_ISO_ON, msk_tb_idle_pkg::ST_FAULT_ENTRY);
  require(msk_tb_idle_pkg::ST_SAVE, msk_tb_idle_pkg::ST_FAULT_ENTRY);
  require(msk_tb_idle_pkg::ST_SAVE_RELEASE, msk_tb_idle_pkg::ST_FAULT_ENTRY);
  require(msk_tb_idle_pkg::ST_SWITCH_OFF, msk_tb_idle_pkg::ST_POWER_GATED);
  require(msk_tb_idle_pkg::ST_SWITCH_ON, msk_tb_idle_pkg::ST_FAULT_WAKE);
  require(msk_tb_idle_pkg::ST_RESTORE, msk_tb_idle_pkg::ST_FAULT_WAKE);
  require(msk_tb_idle_pkg::ST_RESTORE_RELEASE, msk_tb_idle_pkg::ST_FAULT_WAKE);
  require(msk_tb_idle_pkg::ST_FAULT_ENTRY, msk_tb_idle_pkg::ST_CLOCK_GATED);
  require(msk_tb_idle_pkg::ST_FAULT_WAKE, msk_tb_idle_pkg::ST_SWITCH_ON);
  check_transitions("idle_timeout");
  if (u_idle.timeouts < 10)
    report_error($sformatf("%0d timeouts seen, expected 10", u_idle.timeouts));
endtask

// Start an entry and send a wake event in the first cycle of a state
task automatic wake_in_state(int unsigned core, msk_tb_idle_pkg::state_e target);
  logic [31:0] word;
  longint unsigned saves;
  longint unsigned offs;
  saves = u_idle_dev.saves[core];
  offs  = u_idle_dev.power_offs[core];
  raise_idle(one_core(core));
  if (target == msk_tb_idle_pkg::ST_CLOCK_GATED) wait_cycles(100);
  else wait_idle_state(core, target, IDLE_GATE_LIMIT, "entry");
  wake_event[core] = 1'b1;
  @(negedge clk);
  wake_event[core] = 1'b0;
  wait_idle_state(core, msk_tb_idle_pkg::ST_ACTIVE, IDLE_GATE_LIMIT, "wake during entry");
  idle_req[core] = 1'b0;
  read_idle(core, word);
  $display("tb: cycle %0d core %0d woken in %s: %0d saves, %0d switch-offs", cycle, core,
           target.name(), u_idle_dev.saves[core] - saves, u_idle_dev.power_offs[core] - offs);
  case (target)
    msk_tb_idle_pkg::ST_CLOCK_GATED, msk_tb_idle_pkg::ST_ISO_ON: begin
      if (u_idle_dev.saves[core] != saves || u_idle_dev.power_offs[core] != offs) begin
        report_error($sformatf(
                     "core %0d saved or switched off after a wake in %s", core, target.name()));
      end
    end
    msk_tb_idle_pkg::ST_SAVE, msk_tb_idle_pkg::ST_SAVE_RELEASE: begin
      if (u_idle_dev.saves[core] != saves + 1 || u_idle_dev.power_offs[core] != offs) begin
        report_error($sformatf(
                     "core %0d: a wake in %s must finish the save and keep the switch on",
                     core,
                     target.name()
                     ));
      end
    end
    default: begin
      if (u_idle_dev.power_offs[core] != offs + 1) begin
        report_error($sformatf(
                     "core %0d: a wake in %s must complete the switch-off", core, target.name()));
      end
    end
  endcase
endtask

// Wake events during entry, idle requests during a wake and a level change, and trips
task automatic test_idle_races();
  localparam int unsigned WAKE_LEVEL = 3;
  localparam int unsigned TRIP_LEVEL = 1;
  localparam int unsigned SLOW_ANSWER = 600;
  logic [31:0] word;
  longint unsigned when;
  longint unsigned start;
  int unsigned limit;
  int unsigned trip_core;
  bit tripped;

  set_equal_load(160);
  idle_bring_up();

  // A wake event at each step of the entry
  wake_in_state(0, msk_tb_idle_pkg::ST_CLOCK_GATED);
  wake_in_state(1, msk_tb_idle_pkg::ST_ISO_ON);
  wake_in_state(2, msk_tb_idle_pkg::ST_SAVE);
  wake_in_state(3, msk_tb_idle_pkg::ST_SAVE_RELEASE);
  wake_in_state(4, msk_tb_idle_pkg::ST_SWITCH_OFF);
  wake_in_state(5, msk_tb_idle_pkg::ST_POWER_GATED);

  // A wake event in the cycle an idle request gates the clock
  idle_req[6] = 1'b0;
  wait_cycles(2);
  idle_req[6]   = 1'b1;
  wake_event[6] = 1'b1;
  @(negedge clk);
  wake_event[6] = 1'b0;
  wait_idle_state(6, msk_tb_idle_pkg::ST_ACTIVE, 100, "gate and wake in one cycle");
  if (u_idle.transitions[msk_tb_idle_pkg::ST_CLOCK_GATED][msk_tb_idle_pkg::ST_WAKE_CLOCK] < 2) begin
    report_error("core 6 did not gate and wake again");
  end

  // An idle request during a wake is not taken, and not until it is raised again
  wait_cycles(4);
  idle_req[6] = 1'b0;
  u_idle_dev.latency[7][msk_tb_idle_pkg::RESTORE_RISE] = 100;
  power_gate(one_core(7));
  pulse_wake(one_core(7), when);
  wait_idle_state(7, msk_tb_idle_pkg::ST_RESTORE, u_idle.grant_limit + 100, "restore of core 7");
  idle_req[7] = 1'b1;
  wait_idle_state(7, msk_tb_idle_pkg::ST_ACTIVE, 200, "wake with an idle request");
  wait_cycles(300);
  if (u_idle.state[7] != msk_tb_idle_pkg::ST_ACTIVE || !core_clk_en[7]) begin
    report_error("core 7 gated by an idle request held from its wake");
  end
  idle_req[7] = 1'b0;
  @(negedge clk);
  idle_req[7] = 1'b1;
  wait_idle_state(7, msk_tb_idle_pkg::ST_CLOCK_GATED, 4, "idle request raised again");
  idle_req[7] = 1'b0;
  pulse_wake(one_core(7), when);
  wait_idle_state(7, msk_tb_idle_pkg::ST_ACTIVE, 100, "wake of core 7");
  u_idle_dev.set_normal(7);

  // Idle requests while the sequencer lowers and raises a core
  idle_enable_loop();
  u_apb.write(REG_IDLE_WAKE, WAKE_LEVEL);
  set_core_limits(2, 10, 10);
  set_core_limits(3, 4, 4);
  wait_periods(8);
  u_clkgen.relock[2] = 200;
  u_clkgen.relock[3] = 200;
  set_core_limits(2, 0, 5);
  wait (clkgen_req[2]);
  @(negedge clk);
  idle_req[2] = 1'b1;
  @(negedge clk);
  @(negedge clk);
  if (core_clk_en[2]) report_error("core 2 not gated during its clock handshake");
  if (!clkgen_req[2]) $display("tb: core 2 handshake already over when gated");
  idle_req[2] = 1'b0;
  set_core_limits(3, 12, 12);
  start = cycle;
  do
    @(negedge clk);
  while (!(clkgen_req[3] && clk_code_level(
      clkgen_code[3*CLK_CODE_W+:CLK_CODE_W]
  ) > 4) && cycle - start < 4 * PERIOD_CYCLES);
  if (!clkgen_req[3]) report_error("core 3 not raised");
  idle_req[3] = 1'b1;
  @(negedge clk);
  @(negedge clk);
  if (core_clk_en[3]) report_error("core 3 not gated during its clock raise");
  idle_req[3] = 1'b0;
  wait_cycles(20);
  pulse_wake(4'b1100, when);
  wait_idle_all(4'b1100, msk_tb_idle_pkg::ST_ACTIVE, 3000, "wake after a level change");
  $display("tb: cores 2 and 3 clocked again at wake + %0d and %0d, levels %0d and %0d",
           u_idle.clock_on_cycle[2] - when, u_idle.clock_on_cycle[3] - when, u_clkgen.level[2],
           u_clkgen.level[3]);
  u_apb.read(REG_CLK_TIMEOUT, word);
  if (word[3:2] != 0) report_error("clock handshake timed out while its core was gated");
  u_clkgen.relock[2] = CLKGEN_RELOCK;
  u_clkgen.relock[3] = CLKGEN_RELOCK;
  set_core_limits(2, 0, 15);
  set_core_limits(3, 0, 15);

  // Thermal trips while gated, during an entry and during a wake
  u_apb.read(core_reg(9, CORE_TEMP), word);
  limit = word[9:0] + 80;
  u_apb.write(REG_THERM_TRIP, 32'(TRIP_LEVEL << 16) | limit);
  for (int k = 0; k < 3; k++) begin
    trip_core = 9 + k;
    if (k == 0) begin
      power_gate(one_core(trip_core));
    end else if (k == 1) begin
      u_idle_dev.latency[trip_core][msk_tb_idle_pkg::SAVE_RISE] = SLOW_ANSWER;
      raise_idle(one_core(trip_core));
      wait_idle_state(trip_core, msk_tb_idle_pkg::ST_SAVE, IDLE_GATE_LIMIT, "entry before a trip");
    end else begin
      power_gate(one_core(trip_core));
      u_idle_dev.latency[trip_core][msk_tb_idle_pkg::RESTORE_RISE] = SLOW_ANSWER;
      pulse_wake(one_core(trip_core), when);
      wait_idle_state(trip_core, msk_tb_idle_pkg::ST_RESTORE, u_idle.grant_limit + 100,
                      "wake before a trip");
    end
    u_plant.sensor_offset_c[trip_core] = 60.0;
    start = cycle;
    do begin
      wait_cycles(32);
      u_apb.read(core_reg(trip_core, CORE_TEMP), word);
    end while (!word[16] && cycle - start < 8 * SENSOR_PERIOD);
    $display("tb: cycle %0d core %0d tripped %0d in %s", cycle, trip_core, word[16],
             u_idle.state[trip_core].name());
    if (!word[16]) report_error($sformatf("core %0d did not trip", trip_core));
    tripped = (k == 0 && u_idle.state[trip_core] == msk_tb_idle_pkg::ST_POWER_GATED) ||
        (k == 1 && u_idle.state[trip_core] == msk_tb_idle_pkg::ST_SAVE) ||
        (k == 2 && u_idle.state[trip_core] == msk_tb_idle_pkg::ST_RESTORE);
    if (!tripped)
      report_error($sformatf("core %0d trip did not land in its planned state", trip_core));
    read_idle(trip_core, word);
    if (k == 1) begin
      wait_idle_state(trip_core, msk_tb_idle_pkg::ST_POWER_GATED, 2 * SLOW_ANSWER,
                      "entry after a trip");
      idle_req[trip_core] = 1'b0;
    end
    if (k != 2) pulse_wake(one_core(trip_core), when);
    wait_idle_state(trip_core, msk_tb_idle_pkg::ST_ACTIVE, 2 * SLOW_ANSWER + u_idle.grant_limit,
                    "wake of a tripped core");
    u_idle_dev.set_normal(trip_core);
    wait_cycles(3 * SEQ_CLK_TIMEOUT);
    if (u_clkgen.level[trip_core] > TRIP_LEVEL) begin
      report_error($sformatf(
                   "tripped core %0d runs at level %0d above the trip level",
                   trip_core,
                   u_clkgen.level[trip_core]
                   ));
    end
  end
  for (int k = 0; k < 3; k++) u_plant.sensor_offset_c[9+k] = 0.0;

  require(msk_tb_idle_pkg::ST_CLOCK_GATED, msk_tb_idle_pkg::ST_WAKE_CLOCK);
  require(msk_tb_idle_pkg::ST_ISO_ON, msk_tb_idle_pkg::ST_WAKE_CLOCK);
  require(msk_tb_idle_pkg::ST_SAVE_RELEASE, msk_tb_idle_pkg::ST_WAKE_CLOCK);
  require(msk_tb_idle_pkg::ST_SWITCH_OFF, msk_tb_idle_pkg::ST_POWER_GATED);
  require(msk_tb_idle_pkg::ST_POWER_GATED, msk_tb_idle_pkg::ST_RAMP_POWER);
  check_transitions("idle_races");
endtask
