// Sequencer and droop release cases

// Wait for one core's clock request to a level, logged after a cycle
task automatic wait_clock_rise(int unsigned core, int unsigned level, longint unsigned after,
                               longint unsigned limit, output longint unsigned at);
  longint unsigned start;
  start = cycle;
  at = 0;
  while (at == 0 && cycle < start + limit) begin
    @(negedge clk);
    foreach (clock_rise_cycle[i]) begin
      if (clock_rise_core[i] == core && clock_rise_level[i] == level &&
          clock_rise_cycle[i] >= after && at == 0) begin
        at = clock_rise_cycle[i];
      end
    end
  end
endtask

// A droop hold keeps rail 0's decrease waiting while a core is raised within the rail voltage
task automatic test_seq_hold_raise();
  localparam int unsigned LOW_LEVEL = 3;
  localparam int unsigned HELD_CORE = 2;
  localparam int unsigned RAISED_CORE = 1;
  localparam int unsigned DROOP_CYCLES = 3000;
  localparam int unsigned RAISE_LIMIT = 64;
  int unsigned raised_level;
  int unsigned high_code;
  longint unsigned written;
  longint unsigned raised_at;
  longint unsigned released;
  longint unsigned waited;
  bit quiet;
  bit low;

  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the droop");
  program_droop(8, 6, 15, 15, 16'hFFFF, 16'hFFFF);
  u_droop.clear_tallies();

  // Stretch one core, then pin rail 0 low so that its decrease waits
  u_rail.set_override(HELD_CORE, 1'b1, 10);
  wait_cycles(4);
  if (!clk_stretch[HELD_CORE]) report_error($sformatf("core %0d not stretched", HELD_CORE));
  high_code = u_vreg.target_code[0];
  $display("tb: cycle %0d core %0d stretched, rail 0 at code %0d, rail 0 pinned to level %0d",
           cycle, HELD_CORE, high_code, LOW_LEVEL);
  for (int c = 0; c < 8 && c < core_count; c++) set_core_limits(c, LOW_LEVEL, LOW_LEVEL);
  waited = 0;
  do begin
    wait_cycles(10);
    waited += 10;
    low = 1'b1;
    for (int c = 0; c < 8 && c < core_count; c++) low &= (u_clkgen.level[c] == LOW_LEVEL);
  end while (!low && waited < 5000);
  if (!low) report_error($sformatf("rail 0 cores not at level %0d", LOW_LEVEL));
  wait_cycles(300);
  if (u_vreg.target_code[0] != high_code) report_error("rail 0 lowered during the droop");

  // Pick the highest level that the held rail voltage serves with a decrease still due
  raised_level = 0;
  for (int l = LOW_LEVEL + 1; l <= TOP_LEVEL; l++) begin
    if (level_vmin(l) < high_code) raised_level = l;
  end
  if (raised_level == 0) begin
    report_error($sformatf(
                 "rail 0 code %0d leaves no level above %0d to raise", high_code, LOW_LEVEL));
    raised_level = LOW_LEVEL + 1;
  end

  // The raise goes ahead of the held decrease
  clear_request_log();
  set_core_limits(RAISED_CORE, raised_level, raised_level);
  written = cycle;
  $display("tb: cycle %0d core %0d limits set to level %0d during the droop", written, RAISED_CORE,
           raised_level);
  wait_clock_rise(RAISED_CORE, raised_level, written, DROOP_CYCLES, raised_at);
  if (raised_at == 0) begin
    report_error($sformatf(
                 "core %0d not raised to level %0d within %0d cycles of droop hold",
                 RAISED_CORE,
                 raised_level,
                 DROOP_CYCLES
                 ));
  end else begin
    $display("tb: core %0d clock request to level %0d %0d cycles after the limit write",
             RAISED_CORE, raised_level, raised_at - written);
    if (raised_at - written > RAISE_LIMIT) begin
      report_error($sformatf(
                   "core %0d raised %0d cycles after the write, limit %0d",
                   RAISED_CORE,
                   raised_at - written,
                   RAISE_LIMIT
                   ));
    end
    if (!clk_stretch[HELD_CORE]) report_error("droop ended before the check");
  end
  if (cycle < written + DROOP_CYCLES) wait_cycles(written + DROOP_CYCLES - cycle);
  if (u_vreg.target_code[0] != high_code) report_error("rail 0 lowered during the droop");

  // The decrease follows the end of the droop
  u_rail.set_override(HELD_CORE, 1'b1, 0);
  released = cycle;
  $display("tb: cycle %0d droop ends", released);
  wait_cycles(HOLD_RESUME_LIMIT + 8);
  wait_devices_quiet(20000, quiet);
  if (!quiet || u_vreg.target_code[0] != level_vmin(raised_level)) begin
    report_error($sformatf(
                 "rail 0 regulator at target %0d (settled %0b), expected code %0d",
                 u_vreg.target_code[0],
                 quiet,
                 level_vmin(
                     raised_level
                 )
                 ));
  end
  for (int c = 0; c < 8 && c < core_count; c++) begin
    if (u_clkgen.level[c] != ((c == RAISED_CORE) ? raised_level : LOW_LEVEL)) begin
      report_error($sformatf("core %0d at level %0d after the droop", c, u_clkgen.level[c]));
    end
  end
  $display("tb: cycle %0d rail 0 at code %0d, %0d decreases checked against stretch", cycle,
           u_vreg.target_code[0], decreases_seen);
  u_rail.release_overrides();
endtask

// Tokens charged by a droop release and the clock raises that follow it
task automatic test_seq_droop_charge();
  localparam int unsigned PERSIST = 200;
  localparam int unsigned RELEASE = 100;
  localparam int unsigned SLOT = 300;
  localparam int unsigned STEPS = 3;
  localparam int unsigned STEP_PER_LEVEL = 32'h10_0000;
  localparam int unsigned BUCKET = 32'h400_0000;
  localparam int unsigned TOLERANCE = 4096;
  int unsigned core;
  int unsigned rail;
  int unsigned cap_low;
  int unsigned charge_count;
  longint unsigned after_throttle;
  longint signed drop;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  longint unsigned poll_cycle[$];
  longint unsigned poll_tokens[$];
  longint unsigned charge_cycle[$];
  longint unsigned charge_size[$];
  longint unsigned limit;
  bit quiet;

  core = 1;
  rail = core / 8;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the droop");

  // Every core of the rail at the top, so that the core's clock follows its droop cap
  for (int c = 8 * rail; c < 8 * rail + 8 && c < core_count; c++) begin
    set_core_limits(c, TOP_LEVEL, TOP_LEVEL);
  end
  wait_devices_quiet(40000, quiet);
  if (u_clkgen.level[core] != TOP_LEVEL) report_error("core not at the top level");
  program_droop(6, 4, 9, 7, PERSIST, RELEASE);

  // Fill a large bucket, then refill one token a cycle so that every charge shows
  program_ramp(1, SLOT, BUCKET, BUCKET / 16, STEP_PER_LEVEL);
  wait_cycles(SLOT + 40);
  u_apb.write(REG_RAMP_REFILL, 32'd1);
  ramp_rate = 1;
  u_droop.grant_limit = 2 * SLOT + 40;
  u_apb.read_check(rail_reg(rail, RAMP_TOKENS), BUCKET, '1, "RAMP_TOKENS with a full bucket");

  // Three escalations, then the release
  u_rail.set_override(core, 1'b1, 10);
  wait_cycles(PERSIST + (STEPS - 1) * (PERSIST + 1) + 40);
  cap_low = u_droop.cap[core];
  $display("tb: cycle %0d core %0d droop cap %0d after %0d escalations", cycle, core, cap_low,
           STEPS);
  if (cap_low != TOP_LEVEL - STEPS) report_error($sformatf("droop cap %0d", cap_low));
  u_rail.set_override(core, 1'b1, 0);

  // Follow the rail's tokens until the core is back at the top
  addrs = new[1];
  addrs[0] = rail_reg(rail, RAMP_TOKENS);
  limit = cycle + RELEASE + (TOP_LEVEL - cap_low + 1) * (2 * SLOT + RELEASE + 100) + 2000;
  do begin
    u_apb.read_burst(addrs, data, sampled);
    poll_cycle.push_back(sampled[0]);
    poll_tokens.push_back(data[0][26:0]);
  end while (!(u_clkgen.level[core] == TOP_LEVEL && u_droop.cap[core] == TOP_LEVEL &&
               !issue_throttle[core]) && cycle < limit);
  wait_cycles(SLOT + 20);
  u_apb.read_burst(addrs, data, sampled);
  poll_cycle.push_back(sampled[0]);
  poll_tokens.push_back(data[0][26:0]);
  $display("tb: cycle %0d %0d reads of RAMP_TOKENS[%0d], core %0d at level %0d", cycle,
           poll_cycle.size(), rail, core, u_clkgen.level[core]);

  // Find the charges from the drop between two reads and one token of refill a cycle
  for (int i = 1; i < poll_cycle.size(); i++) begin
    drop = longint'(poll_tokens[i-1]) + longint'(poll_cycle[i] - poll_cycle[i-1]) -
        longint'(poll_tokens[i]);
    if (drop > TOLERANCE) begin
      charge_cycle.push_back(poll_cycle[i]);
      charge_size.push_back(drop);
      $display("tb: charge of 0x%0h tokens read in cycle %0d", drop, poll_cycle[i]);
    end
  end

  // The throttle release is charged the whole step of its level, each cap raise and clock
  // raise together one level's step
  if (charge_size.size() == 0) begin
    report_error("no charge seen during the release");
  end else begin
    if (charge_size[0] + TOLERANCE < longint'(cap_low) * STEP_PER_LEVEL ||
        charge_size[0] > longint'(cap_low) * STEP_PER_LEVEL + TOLERANCE) begin
      report_error(
          $sformatf(
          "throttle release charged 0x%0h, expected 0x%0h", charge_size[0], cap_low * STEP_PER_LEVEL
          ));
    end
    after_throttle = 0;
    charge_count   = 0;
    for (int i = 1; i < charge_size.size(); i++) begin
      after_throttle += charge_size[i];
      charge_count++;
      if (charge_size[i] + TOLERANCE < STEP_PER_LEVEL ||
          charge_size[i] > STEP_PER_LEVEL + TOLERANCE) begin
        report_error($sformatf(
                     "charge of 0x%0h in cycle %0d, expected one level step 0x%0h",
                     charge_size[i],
                     charge_cycle[i],
                     STEP_PER_LEVEL
                     ));
      end
    end
    $display("tb: %0d cap steps charged 0x%0h in %0d charges, expected 0x%0h in %0d",
             TOP_LEVEL - cap_low, after_throttle, charge_count,
             (TOP_LEVEL - cap_low) * STEP_PER_LEVEL, TOP_LEVEL - cap_low);
    if (charge_count != TOP_LEVEL - cap_low) begin
      report_error(
          $sformatf(
          "%0d charges after the throttle release, expected %0d", charge_count, TOP_LEVEL - cap_low
          ));
    end
  end
  if (u_clkgen.level[core] != TOP_LEVEL) report_error("core not back at the top level");
  u_droop.report("charge");
  u_rail.release_overrides();
endtask

// A crossing just after a throttle release request, whose grant then comes in a quiet cycle
task automatic test_seq_withdraw();
  localparam int unsigned RELEASE = 50;
  int unsigned core;
  longint unsigned raised;
  longint unsigned crossed;
  longint unsigned granted;
  longint unsigned fell;
  longint unsigned waited;
  bit quiet;

  core = 1;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the droop");
  program_droop(6, 4, 9, 7, 16'hFFFF, RELEASE);
  program_ramp(8, 0, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  u_droop.clear_tallies();

  for (int offset = 0; offset < 3; offset++) begin
    // Throttle the core and wait for its release request
    u_rail.set_override(core, 1'b1, 10);
    wait_cycles(10);
    u_rail.set_override(core, 1'b1, 0);
    waited = 0;
    while (!u_dut.droop_ramp.req[core] && waited < RELEASE + 100) begin
      @(negedge clk);
      waited++;
    end
    if (!u_dut.droop_ramp.req[core] || !issue_throttle[core]) begin
      report_error($sformatf("offset %0d: no throttle release request", offset));
      continue;
    end
    raised = cycle;

    // One code over the stretch release level, below both thresholds
    wait_cycles(offset);
    u_rail.set_override(core, 1'b1, 5);
    wait_cycles(1);
    crossed = cycle;
    u_rail.set_override(core, 1'b1, 0);

    // The grant of the withdrawn request leaves throttle set
    waited = 0;
    while (!u_dut.droop_ramp.grant[core] && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    granted = cycle;
    if (!u_dut.droop_ramp.grant[core]) begin
      report_error($sformatf("offset %0d: no grant within 40 cycles", offset));
    end
    wait_cycles(2);
    $display("tb: offset %0d: request in cycle %0d, crossing in cycle %0d, grant in cycle %0d",
             offset, raised, crossed, granted);
    if (!issue_throttle[core]) begin
      report_error($sformatf(
                   "offset %0d: throttle dropped by the grant in cycle %0d of a request that a crossing followed",
                   offset,
                   granted
                   ));
      continue;
    end

    // A new request after the release time releases throttle
    waited = 0;
    while (issue_throttle[core] && waited < 2 * RELEASE + 100) begin
      @(negedge clk);
      waited++;
    end
    fell = cycle;
    if (issue_throttle[core]) begin
      report_error($sformatf("offset %0d: throttle never released", offset));
    end else begin
      $display("tb: offset %0d: throttle released in cycle %0d, %0d cycles after the crossing",
               offset, fell, fell - crossed);
      if (fell < crossed + RELEASE) begin
        report_error($sformatf(
                     "offset %0d: throttle released %0d cycles after the crossing, release time %0d",
                     offset,
                     fell - crossed,
                     RELEASE
                     ));
      end
    end
    wait_cycles(20);
  end
  u_droop.report("withdraw");
  u_rail.release_overrides();
endtask
