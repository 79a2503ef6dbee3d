// Droop response tests

// Escalation to clock request: the cap drops one cycle after the escalation,
// the sequencer's effective target follows three cycles later and its clock
// request rises in the cycle after that.
localparam int unsigned ESCALATE_CLOCK_DELAY = 5;
localparam int unsigned HOLD_RESUME_LIMIT = 16;

// Lowest of the four droop levels now in force
function automatic int unsigned lowest_droop_level();
  int unsigned lowest;
  lowest = u_droop.stretch_threshold;
  if (u_droop.stretch_release < lowest) lowest = u_droop.stretch_release;
  if (u_droop.throttle_threshold < lowest) lowest = u_droop.throttle_threshold;
  if (u_droop.throttle_release < lowest) lowest = u_droop.throttle_release;
  return lowest;
endfunction

// Draw thresholds between two codes, with release levels at or below them
task automatic program_random_droop(int unsigned low, int unsigned high,
                                    int unsigned release_cycles, bit crossed = 1'b0);
  int unsigned stretch_threshold;
  int unsigned stretch_release;
  int unsigned throttle_threshold;
  int unsigned throttle_release;
  stretch_threshold = $urandom_range(high, low);
  stretch_release   = stretch_threshold - $urandom_range(2, 0);
  if (stretch_release < 1) stretch_release = 1;
  if (crossed) throttle_threshold = stretch_threshold - $urandom_range(1, 0);
  else throttle_threshold = stretch_threshold + $urandom_range(3, 1);
  if (throttle_threshold > 15) throttle_threshold = 15;
  if (throttle_threshold < 1) throttle_threshold = 1;
  throttle_release = throttle_threshold - $urandom_range(3, 0);
  if (throttle_release < 1) throttle_release = 1;
  program_droop(stretch_threshold, stretch_release, throttle_threshold, throttle_release, 16'hFFFF,
                release_cycles);
endtask

// Drive every core with bursts of random codes between quiet gaps
task automatic drive_random_codes(longint unsigned cycles, int unsigned gap_max);
  int unsigned hold[NUM_CORES];
  bit burst[NUM_CORES];
  int unsigned code[NUM_CORES];
  int unsigned quiet_top;
  for (int c = 0; c < core_count; c++) begin
    hold[c]  = $urandom_range(gap_max, 0);
    burst[c] = 1'b0;
    code[c]  = 0;
  end
  repeat (cycles) begin
    @(negedge clk);
    quiet_top = lowest_droop_level();
    for (int c = 0; c < core_count; c++) begin
      if (hold[c] == 0) begin
        burst[c] = !burst[c];
        hold[c]  = burst[c] ? $urandom_range(40, 1) : $urandom_range(gap_max, 1);
      end
      hold[c]--;
      if (burst[c]) begin
        if ($urandom_range(2, 0) == 0) code[c] = $urandom_range(15, 0);
      end else begin
        code[c] = (quiet_top == 0) ? 0 : $urandom_range(quiet_top - 1, 0);
      end
      u_rail.set_override(c, 1'b1, code[c]);
    end
  end
endtask

// Wait until the model shows no stretch, throttle or waiting request
task automatic wait_droop_quiet(longint unsigned limit, output bit quiet);
  longint unsigned waited;
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
    quiet = 1'b1;
    for (int c = 0; c < core_count; c++) begin
      if (u_droop.stretch[c] || u_droop.throttle[c]) quiet = 1'b0;
    end
  end while (!quiet && waited < limit);
endtask

// Compare every DROOP_STATUS word and the summary bit with the model, then clear them
task automatic check_droop_status(string what);
  logic [31:0] expected;
  bit any;
  any = 1'b0;
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    expected = u_droop.status_word(w);
    if (expected != 0) any = 1'b1;
    u_apb.read_check(REG_DROOP_STATUS + 16'(4 * w), expected, '1, $sformatf(
                     "DROOP_STATUS[%0d] %s", w, what));
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(any) << IRQ_DROOP, 32'(1 << IRQ_DROOP), $sformatf(
                   "IRQ_STATUS.DROOP %s", what));
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.write(REG_DROOP_STATUS + 16'(4 * w), 32'hFFFF_FFFF);
  end
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.read_check(REG_DROOP_STATUS + 16'(4 * w), u_droop.status_word(w), '1, $sformatf(
                     "DROOP_STATUS[%0d] %s, after the clear", w, what));
  end
endtask

// Require that a phase saw each kind of event
function automatic void require_events(string what, bit need_throttle_falls);
  if (u_droop.stretch_crossings == 0 || u_droop.stretch_rises == 0) begin
    report_error($sformatf("%s: no stretch threshold crossing seen", what));
  end
  if (u_droop.stretch_falls == 0) report_error($sformatf("%s: no stretch release seen", what));
  if (u_droop.throttle_crossings == 0 || u_droop.throttle_rises == 0) begin
    report_error($sformatf("%s: no throttle threshold crossing seen", what));
  end
  if (need_throttle_falls && u_droop.throttle_falls == 0) begin
    report_error($sformatf("%s: no throttle release seen", what));
  end
  if (u_droop.missed_changes != 0) begin
    report_error(
        $sformatf(
        "%s: %0d output changes not seen two cycles after their cause", what, u_droop.missed_changes
        ));
  end
  if (u_droop.stretch_rises != 0 && u_droop.worst_stretch_latency != 2) begin
    report_error(
        $sformatf(
        "%s: worst stretch latency %0d cycles, expected 2", what, u_droop.worst_stretch_latency));
  end
  if (u_droop.throttle_rises != 0 && u_droop.worst_throttle_latency != 2) begin
    report_error(
        $sformatf(
        "%s: worst throttle latency %0d cycles, expected 2", what, u_droop.worst_throttle_latency));
  end
endfunction

// Stretch and throttle timing on every crossing, from the rail plant and from random codes
task automatic test_droop_latency();
  int unsigned highest;
  int unsigned low;
  int unsigned high;
  bit quiet;

  // Switch the cores of each rail between busy and quiet together
  for (int c = 0; c < core_count; c++) u_cores.set_load(c, 256, 8, 160 + 56 * (c / 8));
  bring_up(6.0 * NUM_CORES);
  wait_periods(4);
  u_droop.grant_limit = ramp_bound();

  // Codes from the rail plant
  $display("tb: cycle %0d droop codes from the rail plant", cycle);
  u_rail.clear_deepest();
  u_rail.drive_sensors = 1'b1;
  wait_cycles(1500);
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: rail %0d deepest droop %.1f mV", r, u_rail.deepest_mv[r]);
  end
  highest = u_rail.highest_code;
  $display("tb: highest plant code %0d", highest);
  if (highest < 4) begin
    report_error($sformatf("rail plant: highest code %0d is too shallow for a threshold", highest));
  end
  low  = (highest / 3 > 2) ? highest / 3 : 2;
  high = (2 * highest / 3 > low) ? 2 * highest / 3 : low;
  u_droop.clear_tallies();
  for (int round = 0; round < 3; round++) begin
    program_random_droop(low, high, $urandom_range(40, 4));
    wait_cycles(5000);
    $display("tb: cycle %0d %0d stretch and %0d throttle rises so far, highest code %0d", cycle,
             u_droop.stretch_rises, u_droop.throttle_rises, u_rail.highest_code);
  end
  u_droop.report("rail plant");
  require_events("rail plant", 1'b0);
  u_rail.drive_sensors = 1'b0;

  // Random codes on every core
  $display("tb: cycle %0d random droop codes", cycle);
  u_droop.clear_tallies();
  for (int round = 0; round < 4; round++) begin
    int unsigned release_cycles;
    release_cycles = $urandom_range(24, 2);
    program_random_droop(3, 12, release_cycles, round == 3);
    drive_random_codes(4000, 2 * release_cycles + 30);
    $display("tb: cycle %0d %0d stretch and %0d throttle rises, %0d throttle releases so far",
             cycle, u_droop.stretch_rises, u_droop.throttle_rises, u_droop.throttle_falls);
  end

  // Let every core go quiet and release
  for (int c = 0; c < core_count; c++) u_rail.set_override(c, 1'b1, 0);
  wait_droop_quiet(2000, quiet);
  if (!quiet) report_error("droop: outputs still active 2000 cycles after the codes went to 0");
  u_droop.report("random codes");
  require_events("random codes", 1'b1);
  check_droop_status("after the random codes");
  u_rail.release_overrides();
endtask

// Escalation at the clock generator and release through delayed ramp grants
task automatic test_droop_escalate();
  localparam int unsigned PERSIST = 200;
  localparam int unsigned RELEASE = 100;
  localparam int unsigned SLOT = 300;
  localparam int unsigned STEPS = 3;
  int unsigned core;
  int unsigned start_level;
  int unsigned first;
  int offset;
  int first_offset;
  int found;
  longint unsigned stretch_at;
  longint unsigned quiet_from;
  longint unsigned grant[$];
  longint unsigned cap_grant[$];
  longint unsigned raise_at[$];
  int unsigned raise_level[$];
  longint unsigned last_expected;
  int unsigned cap_expected;
  int unsigned slots_expected;
  int unsigned reads;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  logic [31:0] word;
  bit quiet;
  int unsigned waited;

  core = 1;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the droop");
  start_level = u_clkgen.level[core];
  $display("tb: cycle %0d core %0d runs at level %0d", cycle, core, start_level);
  if (start_level < STEPS + 1) begin
    report_error($sformatf(
                 "core %0d at level %0d, too low for %0d escalations", core, start_level, STEPS));
  end
  // Hold the floor of every core on the rail at the top, so that the rail's sequence
  // runs only for the droop cap and the core's level follows the cap at once
  for (int c = 8 * (core / 8); c < 8 * (core / 8) + 8 && c < core_count; c++) begin
    set_core_limits(c, TOP_LEVEL, TOP_LEVEL);
  end
  program_droop(6, 4, 9, 7, PERSIST, RELEASE);
  program_ramp(1, SLOT, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  u_droop.grant_limit = ramp_bound();
  wait_cycles(SLOT + 10);
  u_droop.clear_tallies();
  clear_request_log();

  // Hold a droop for three escalation steps
  u_rail.set_override(core, 1'b1, 10);
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!clk_stretch[core] && waited < 16);
  stretch_at = cycle;
  if (!clk_stretch[core]) report_error($sformatf("core %0d not stretched at code 10", core));
  $display("tb: cycle %0d core %0d stretched", stretch_at, core);
  wait_cycles(PERSIST + (STEPS - 1) * (PERSIST + 1) + 40);
  word = model_droop_word(core);
  u_apb.read_check(core_reg(core, CORE_DROOP), word, 32'hFFFF, "CORE_DROOP during the droop");
  $display("tb: cycle %0d core %0d droop word 0x%04h expected", cycle, core, word[15:0]);

  // Each escalation lowers the clock at once, one level each time
  found = 0;
  first_offset = -1;
  for (int i = 0; i < u_droop.escalation_cycle.size(); i++) begin
    if (u_droop.escalation_core[i] != core) continue;
    found++;
    first = 0;
    while (first < clock_rise_cycle.size() && (clock_rise_core[first] != core ||
                                               clock_rise_cycle[first] <= u_droop.escalation_cycle[i]))
    first++;
    if (first >= clock_rise_cycle.size()) begin
      report_error($sformatf(
                   "escalation %0d at cycle %0d: no clock request followed",
                   found,
                   u_droop.escalation_cycle[i]
                   ));
      continue;
    end
    offset = int'(clock_rise_cycle[first] - u_droop.escalation_cycle[i]);
    $display(
        "tb: escalation %0d at cycle %0d to cap %0d, clock request to level %0d %0d cycles later",
        found, u_droop.escalation_cycle[i], u_droop.escalation_cap[i], clock_rise_level[first],
        offset);
    if (clock_rise_level[first] != u_droop.escalation_cap[i]) begin
      report_error($sformatf(
                   "escalation %0d: clock request to level %0d, expected the cap %0d",
                   found,
                   clock_rise_level[first],
                   u_droop.escalation_cap[i]
                   ));
    end
    if (offset != int'(ESCALATE_CLOCK_DELAY)) begin
      report_error($sformatf(
                   "escalation %0d: clock request %0d cycles after it, expected %0d",
                   found,
                   offset,
                   ESCALATE_CLOCK_DELAY
                   ));
    end
    if (first_offset < 0) first_offset = offset;
    else if (offset != first_offset) begin
      report_error($sformatf(
                   "escalation %0d: clock request %0d cycles after it, the first was %0d",
                   found,
                   offset,
                   first_offset
                   ));
    end
  end
  if (found != STEPS) begin
    report_error(
        $sformatf(
        "%0d escalations in %0d cycles of droop, expected %0d", found, cycle - stretch_at, STEPS));
  end
  if (u_droop.escalation_cycle.size() != 0 && u_droop.escalation_cycle[0] != stretch_at + PERSIST) begin
    report_error($sformatf(
                 "first escalation at cycle %0d, expected %0d",
                 u_droop.escalation_cycle[0],
                 stretch_at + PERSIST
                 ));
  end
  for (int i = 0; i < clock_rise_cycle.size(); i++) begin
    if (clock_rise_core[i] == core && clock_rise_level[i] > clock_rise_from[i]) begin
      report_error($sformatf(
                   "core %0d raised to level %0d during the droop", core, clock_rise_level[i]));
    end
  end

  // Drop the droop and predict every release step from the throttle release
  cap_expected = u_droop.cap[core];
  clear_request_log();
  u_rail.set_override(core, 1'b1, 0);
  $display("tb: cycle %0d droop ends", cycle);
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (issue_throttle[core] && waited < RELEASE + ramp_bound() + 16);
  if (issue_throttle[core]) report_error($sformatf("throttle of core %0d never released", core));
  @(negedge clk);
  quiet_from = u_droop.quiet_from[core];
  $display("tb: cycle %0d throttle of core %0d released, quiet from cycle %0d",
           u_droop.throttle_fall_cycle[core], core, quiet_from);
  if (u_droop.throttle_fall_cycle[core] != quiet_from + RELEASE + 2 + RAMP_FIRST_GRANT) begin
    report_error($sformatf(
                 "throttle released in cycle %0d, expected %0d (quiet from %0d, release time %0d)",
                 u_droop.throttle_fall_cycle[core],
                 quiet_from + RELEASE + 2 + RAMP_FIRST_GRANT,
                 quiet_from,
                 RELEASE
                 ));
  end

  // The slot of each grant delays the next one: cap step, clock raise, cap step
  grant.push_back(u_droop.throttle_fall_cycle[core] - 1);
  for (int step = 0; step < int'(15 - cap_expected); step++) begin
    cap_grant.push_back(grant[grant.size()-1] + SLOT + RAMP_SLOT_GAP);
    grant.push_back(cap_grant[step]);
    grant.push_back(cap_grant[step] + SLOT + RAMP_SLOT_GAP);
    raise_at.push_back(cap_grant[step] + SLOT + RAMP_SLOT_GAP + 1);
    raise_level.push_back(cap_expected + step + 1);
  end
  last_expected = raise_at[raise_at.size()-1];
  foreach (raise_at[i]) begin
    $display("tb: expected cap %0d from cycle %0d and the clock raise to it in cycle %0d",
             raise_level[i], cap_grant[i] + 1, raise_at[i]);
  end

  // Follow the cap and the rail's slots over the bus until the last raise
  addrs = new[2];
  addrs[0] = core_reg(core, CORE_DROOP);
  addrs[1] = rail_reg(core / 8, RAMP_STATE);
  reads = 0;
  while (cycle < last_expected + 20) begin
    u_apb.read_burst(addrs, data, sampled);
    reads++;
    word = 32'(cap_expected);
    foreach (cap_grant[g]) if (cap_grant[g] + 1 <= sampled[0]) word[3:0]++;
    word[15:8] = 8'(STEPS);
    word[7] = (word[3:0] != 15);
    if ((data[0] & 32'hFFFF) != word) begin
      report_error($sformatf(
                   "CORE_DROOP[%0d] in cycle %0d reads 0x%04h, expected 0x%04h",
                   core,
                   sampled[0],
                   data[0][15:0],
                   word[15:0]
                   ));
    end
    slots_expected = 0;
    foreach (grant[g]) begin
      if (grant[g] < sampled[1] && sampled[1] <= grant[g] + SLOT) slots_expected++;
    end
    if (data[1][11:8] != slots_expected) begin
      report_error($sformatf(
                   "RAMP_STATE[%0d] in cycle %0d shows %0d slots in use, expected %0d",
                   core / 8,
                   sampled[1],
                   data[1][11:8],
                   slots_expected
                   ));
    end
  end
  $display("tb: %0d reads of the cap and slots during the release", reads);

  // Compare the clock raises with the prediction
  found = 0;
  for (int i = 0; i < clock_rise_cycle.size(); i++) begin
    if (clock_rise_core[i] != core) continue;
    $display("tb: clock request of core %0d to level %0d in cycle %0d", core, clock_rise_level[i],
             clock_rise_cycle[i]);
    if (found < raise_at.size() &&
        (clock_rise_cycle[i] != raise_at[found] || clock_rise_level[i] != raise_level[found])) begin
      report_error($sformatf(
                   "release %0d: clock request to level %0d in cycle %0d, expected level %0d in cycle %0d",
                   found + 1,
                   clock_rise_level[i],
                   clock_rise_cycle[i],
                   raise_level[found],
                   raise_at[found]
                   ));
    end
    found++;
  end
  if (found != raise_at.size()) begin
    report_error($sformatf(
                 "%0d clock requests of core %0d during the release, expected %0d",
                 found,
                 core,
                 raise_at.size()
                 ));
  end
  u_apb.read_check(core_reg(core, CORE_DROOP), {16'h0, 8'(STEPS), 8'h0F}, 32'hFFFF,
                   "CORE_DROOP after the release");
  wait_cycles(CLKGEN_RELOCK + 10);
  if (u_clkgen.level[core] != start_level) begin
    report_error($sformatf(
                 "core %0d at level %0d after the release, expected %0d",
                 core,
                 u_clkgen.level[core],
                 start_level
                 ));
  end
  u_droop.report("escalation");
endtask

// A droop that persists until a low core's cap reaches level 0, then its release
task automatic test_droop_to_zero();
  localparam int unsigned PERSIST = 200;
  localparam int unsigned RELEASE = 100;
  localparam int unsigned LOW_LEVEL = 2;
  localparam int unsigned ESCALATIONS = 4;
  int unsigned core;
  int unsigned found;
  int unsigned expected_cap;
  longint unsigned stretch_at;
  longint unsigned limit;
  logic [31:0] word;
  logic [31:0] data;
  bit quiet;

  core = 1;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(4);

  // Pin every core of the rail low, so that two escalations take the cap to 0
  for (int c = 8 * (core / 8); c < 8 * (core / 8) + 8 && c < core_count; c++) begin
    set_core_limits(c, LOW_LEVEL, LOW_LEVEL);
  end
  wait_devices_quiet(40000, quiet);
  if (u_clkgen.level[core] != LOW_LEVEL) begin
    report_error($sformatf("core %0d at level %0d, expected %0d", core, u_clkgen.level[core],
                           LOW_LEVEL));
  end
  program_droop(6, 4, 9, 7, PERSIST, RELEASE);
  program_ramp(8, 0, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  u_droop.grant_limit = ramp_bound();
  u_droop.clear_tallies();
  clear_request_log();

  // Hold the droop for four escalations
  u_rail.set_override(core, 1'b1, 10);
  do @(negedge clk); while (!clk_stretch[core]);
  stretch_at = cycle;
  wait_cycles(PERSIST + (ESCALATIONS - 1) * (PERSIST + 1) + 40);
  word = model_droop_word(core);
  u_apb.read(core_reg(core, CORE_DROOP), data);
  $display("tb: cycle %0d core %0d CORE_DROOP 0x%04h, model 0x%04h", cycle, core, data[15:0],
           word[15:0]);
  if (data[3:0] != 0 || data[15:8] != ESCALATIONS) begin
    report_error($sformatf(
                 "CORE_DROOP[%0d] cap %0d after %0d escalations, expected cap 0 and count %0d",
                 core,
                 data[3:0],
                 data[15:8],
                 ESCALATIONS
                 ));
  end
  if ((data & 32'hFFFF) != word) report_error("CORE_DROOP differs from the droop model");

  // Each escalation: cap one below the lower of cap and level, down to 0
  found = 0;
  expected_cap = LOW_LEVEL;
  for (int i = 0; i < u_droop.escalation_cycle.size(); i++) begin
    if (u_droop.escalation_core[i] != core) continue;
    expected_cap = (expected_cap > 0) ? expected_cap - 1 : 0;
    if (u_droop.escalation_cycle[i] != stretch_at + PERSIST + found * (PERSIST + 1) ||
        u_droop.escalation_cap[i] != expected_cap) begin
      report_error($sformatf(
                   "escalation %0d in cycle %0d to cap %0d, expected cycle %0d and cap %0d",
                   found + 1,
                   u_droop.escalation_cycle[i],
                   u_droop.escalation_cap[i],
                   stretch_at + PERSIST + found * (PERSIST + 1),
                   expected_cap
                   ));
    end
    found++;
  end
  if (found != ESCALATIONS) report_error($sformatf("%0d escalations, expected %0d", found,
                                                   ESCALATIONS));
  found = 0;
  foreach (clock_rise_cycle[i]) begin
    if (clock_rise_core[i] != core) continue;
    $display("tb: core %0d clock request to level %0d in cycle %0d", core, clock_rise_level[i],
             clock_rise_cycle[i]);
    if (clock_rise_level[i] != LOW_LEVEL - 1 - found) begin
      report_error($sformatf(
                   "clock request %0d to level %0d, expected %0d",
                   found + 1,
                   clock_rise_level[i],
                   LOW_LEVEL - 1 - found
                   ));
    end
    found++;
  end
  if (found != LOW_LEVEL) report_error($sformatf("%0d clock requests, expected %0d", found,
                                                 LOW_LEVEL));
  if (u_clkgen.level[core] != 0)
    report_error($sformatf("core %0d at level %0d under cap 0", core, u_clkgen.level[core]));

  // The release raises the cap to 15 and the core back to its own level
  u_rail.set_override(core, 1'b1, 0);
  limit = cycle + 20 * (RELEASE + ramp_bound() + 100);
  while ((u_droop.cap[core] != 15 || issue_throttle[core]) && cycle < limit) @(negedge clk);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy after the release");
  u_apb.read(core_reg(core, CORE_DROOP), data);
  if (data[3:0] != 15 || data[5]) begin
    report_error($sformatf("CORE_DROOP[%0d] 0x%04h after the release", core, data[15:0]));
  end
  if (u_clkgen.level[core] != LOW_LEVEL) begin
    report_error($sformatf(
                 "core %0d at level %0d after the release, expected %0d",
                 core,
                 u_clkgen.level[core],
                 LOW_LEVEL
                 ));
  end
  $display("tb: cycle %0d core %0d back at level %0d with cap %0d", cycle, core,
           u_clkgen.level[core], data[3:0]);
  u_droop.report("escalation to zero");
  u_rail.release_overrides();
endtask

// A droop on rail 0 during its voltage decrease holds the decrease until it ends
task automatic test_droop_vdown();
  localparam int unsigned LOW_LEVEL = 3;
  longint unsigned start;
  longint unsigned released;
  longint unsigned rail0_decrease;
  longint unsigned rail1_decrease;
  longint unsigned limit;
  bit quiet;
  int unsigned waited;

  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the decrease");
  $display("tb: rail 0 at code %0d, rail 1 at code %0d", u_vreg.target_code[0],
           u_vreg.target_code[1]);
  program_droop(8, 6, 15, 15, 16'hFFFF, 16'hFFFF);
  u_droop.clear_tallies();
  clear_request_log();

  // Lower the ceilings of rails 0 and 1
  for (int c = 0; c < 16; c++) set_core_limits(c, 0, LOW_LEVEL);
  $display("tb: cycle %0d ceilings of rails 0 and 1 lowered to level %0d", cycle, LOW_LEVEL);

  // Stretch cores 2 and then 5 of rail 0 once its clocks start down
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (clkgen_req[7:0] == 0 && waited < 2000);
  if (clkgen_req[7:0] == 0) report_error("no clock decrease on rail 0 after the ceilings fell");
  start = cycle;
  $display("tb: cycle %0d rail 0 clocks going down, droop on core 2", start);
  u_rail.set_override(2, 1'b1, 10);
  wait_cycles(1000);
  $display("tb: cycle %0d droop on core 5", cycle);
  u_rail.set_override(5, 1'b1, 9);
  wait_cycles(500);
  $display("tb: cycle %0d droop on core 2 ends", cycle);
  u_rail.set_override(2, 1'b1, 0);
  wait_cycles(1000);
  $display("tb: cycle %0d droop on core 5 ends", cycle);
  u_rail.set_override(5, 1'b1, 0);
  released = cycle + 2;

  // Rail 0 decreases only after the last stretch, rail 1 without waiting
  limit = released + HOLD_RESUME_LIMIT + (VRAIL_PER_VCODE * 256 * 256) / slew_step;
  wait_cycles(HOLD_RESUME_LIMIT + 8);
  rail0_decrease = 0;
  rail1_decrease = 0;
  foreach (vreg_rise_cycle[i]) begin
    $display("tb: regulator request of rail %0d to code %0d (from %0d) in cycle %0d",
             vreg_rise_rail[i], vreg_rise_code[i], vreg_rise_before[i], vreg_rise_cycle[i]);
    if (vreg_rise_code[i] >= vreg_rise_before[i]) continue;
    if (vreg_rise_rail[i] == 0 && rail0_decrease == 0) rail0_decrease = vreg_rise_cycle[i];
    if (vreg_rise_rail[i] == 1 && rail1_decrease == 0) rail1_decrease = vreg_rise_cycle[i];
  end
  if (rail1_decrease == 0 || rail1_decrease > released) begin
    report_error($sformatf(
                 "rail 1 decrease at cycle %0d, expected while rail 0 waits (before %0d)",
                 rail1_decrease,
                 released
                 ));
  end
  if (rail0_decrease == 0) begin
    report_error($sformatf(
                 "rail 0 issued no decrease within %0d cycles of the release", HOLD_RESUME_LIMIT + 8
                 ));
  end else if (rail0_decrease <= released) begin
    report_error(
        $sformatf(
        "rail 0 decrease in cycle %0d, while stretched (released in %0d)", rail0_decrease, released
        ));
  end else begin
    $display("tb: rail 0 decrease issued %0d cycles after the last stretch fell",
             rail0_decrease - released);
  end

  // The decrease completes
  wait_devices_quiet(limit - cycle, quiet);
  if (!quiet || u_vreg.target_code[0] != level_vmin(LOW_LEVEL)) begin
    report_error($sformatf(
                 "rail 0 regulator at target %0d (settled %0b), expected code %0d",
                 u_vreg.target_code[0],
                 quiet,
                 level_vmin(
                     LOW_LEVEL
                 )
                 ));
  end
  for (int c = 0; c < 8; c++) begin
    if (u_clkgen.level[c] != LOW_LEVEL) begin
      report_error($sformatf("core %0d at level %0d, expected %0d", c, u_clkgen.level[c], LOW_LEVEL
                   ));
    end
  end
  $display("tb: cycle %0d rail 0 at code %0d, %0d decreases checked against stretch", cycle,
           u_vreg.target_code[0], decreases_seen);
  u_droop.report("decrease");
  if (u_droop.stretch_rises < 2) report_error("fewer than two stretch rises during the decrease");
  u_rail.release_overrides();
endtask

// Reset in mid-droop and during release, with an access in the first cycle after each
task automatic test_droop_reset();
  logic [31:0] data;
  logic [15:0] addrs[];
  logic [31:0] words[];
  longint unsigned sampled[];
  longint unsigned released;
  int unsigned cycles;

  apply_reset();
  u_apb.read_check(REG_ID, 32'h4D53_0100, '1, "ID in the first cycle after reset");

  for (int pass = 0; pass < 3; pass++) begin
    // Stretch, throttle and escalate several cores
    program_droop(5, 3, 8, 6, 60, 20);
    if (pass == 2) program_ramp(1, 2000, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
    u_rail.set_override(0, 1'b1, 12);
    u_rail.set_override(1, 1'b1, 12);
    u_rail.set_override(2, 1'b1, 6);
    u_rail.set_override(3, 1'b1, 15);
    for (int c = 4; c < core_count; c++) u_rail.set_override(c, 1'b1, $urandom_range(2, 0));
    wait_cycles(130);
    for (int c = 0; c < 4; c++) begin
      u_apb.read_check(core_reg(c, CORE_DROOP), model_droop_word(c), 32'hFFFF, $sformatf(
                       "CORE_DROOP[%0d] in the droop", c));
    end
    if (u_droop.escalations[0] == 0) report_error("core 0 did not escalate before the reset");

    // The last pass drops the droop, so releases wait for the one slot
    if (pass == 2) begin
      for (int c = 0; c < 3; c++) u_rail.set_override(c, 1'b1, 0);
      wait_cycles(60);
      $display("tb: cycle %0d throttle of cores 0 to 2 after their droop: %b", cycle,
               issue_throttle[2:0]);
    end

    // Reset and read in the first cycle after it
    cycles = (pass == 0) ? 1 : $urandom_range(8, 2);
    $display("tb: cycle %0d reset for %0d cycles (stretch %b, throttle %b)", cycle, cycles,
             clk_stretch[3:0], issue_throttle[3:0]);
    apply_reset(cycles);
    released = cycle;
    ramp_reset_values();
    u_apb.read_check(core_reg(0, CORE_DROOP), 32'h0000_000F, '1,
                     "CORE_DROOP[0] in the first cycle after reset");
    u_apb.read_check(REG_DROOP_STRETCH, 32'h0000_0F0F, '1, "DROOP_STRETCH after reset");
    u_apb.read_check(REG_DROOP_THROTTLE, 32'h0000_0F0F, '1, "DROOP_THROTTLE after reset");
    u_apb.read_check(REG_DROOP_PERSIST, 32'h0000_FFFF, '1, "DROOP_PERSIST after reset");
    u_apb.read_check(REG_DROOP_RELEASE, 32'h0000_FFFF, '1, "DROOP_RELEASE after reset");
    u_apb.read_check(REG_RAMP_CONCURRENT, 32'h1, '1, "RAMP_CONCURRENT after reset");
    u_apb.read_check(REG_RAMP_TIME, 32'hFFFF, '1, "RAMP_TIME after reset");
    u_apb.read_check(rail_reg(0, RAMP_STATE), 32'h0, '1, "RAMP_STATE[0] after reset");

    // The bucket starts empty and refills by one token a cycle
    addrs = new[1];
    addrs[0] = rail_reg(0, RAMP_TOKENS);
    u_apb.read_burst(addrs, words, sampled);
    if (words[0] + 1 < sampled[0] - released || words[0] > sampled[0] - released + 1) begin
      report_error($sformatf(
                   "RAMP_TOKENS[0] 0x%0h in cycle %0d, expected about %0d after an empty bucket",
                   words[0],
                   sampled[0],
                   sampled[0] - released
                   ));
    end

    // Only core 3's code 15 reaches the reset thresholds
    for (int c = 0; c < 4; c++) begin
      u_apb.read_check(core_reg(c, CORE_DROOP), model_droop_word(c), 32'hFFFF, $sformatf(
                       "CORE_DROOP[%0d] after reset", c));
    end
    if (!clk_stretch[3] || !issue_throttle[3]) begin
      report_error("core 3 at code 15 not stretched and throttled with the reset thresholds");
    end
    u_apb.read(REG_DROOP_STATUS, data);
    $display("tb: DROOP_STATUS[0] 0x%08h after reset", data);
    if (data != u_droop.status_word(0)) begin
      report_error(
          $sformatf(
          "DROOP_STATUS[0] 0x%08h after reset, expected 0x%08h", data, u_droop.status_word(0)));
    end
    open_ramp_after_reset();
    u_rail.release_overrides();
    wait_cycles(50);
  end
  u_droop.report("resets");
  if (u_droop.stretch_rises == 0 || u_droop.throttle_rises == 0) begin
    report_error("no stretch or throttle rise seen");
  end
endtask
