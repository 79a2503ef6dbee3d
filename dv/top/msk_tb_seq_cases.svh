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

// A crossing just after a throttle release request withdraws it: no grant, no charge, no slot
task automatic test_seq_withdraw();
  localparam int unsigned RELEASE = 50;
  localparam int unsigned HOLD = 400;
  localparam int unsigned SIZE = 32'h4_0000;
  localparam int unsigned RATE = 32'h100;
  localparam int unsigned STEP = 32'h1000;
  localparam int unsigned WATCH = 12;
  int unsigned core;
  int unsigned rail;
  longint unsigned raised;
  longint unsigned crossed;
  longint unsigned dropped;
  longint unsigned fell;
  longint unsigned waited;
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  int unsigned grants;
  bit quiet;

  core = 1;
  rail = core / 8;
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(6);
  wait_devices_quiet(20000, quiet);
  if (!quiet) report_error("devices still busy before the droop");

  // Pin the rail's cores where they run, so that only the droop response asks for grants
  for (int c = 8 * rail; c < 8 * rail + 8 && c < core_count; c++) begin
    set_core_limits(c, u_clkgen.level[c], u_clkgen.level[c]);
  end
  program_droop(6, 4, 9, 7, 16'hFFFF, RELEASE);
  program_ramp(8, HOLD, SIZE, RATE, STEP);
  u_droop.clear_tallies();
  addrs = new[2];
  addrs[0] = rail_reg(rail, RAMP_STATE);
  addrs[1] = rail_reg(rail, RAMP_TOKENS);

  for (int offset = 0; offset < 3; offset++) begin
    // Wait for a full bucket and a free slot, then throttle the core
    waited = 0;
    do begin
      wait_cycles(16);
      waited += 16;
      u_apb.read_burst(addrs, data, sampled);
    end while ((data[0][11:8] != 0 || data[1] != SIZE) && waited < 4 * HOLD + SIZE / RATE);
    if (data[0][11:8] != 0 || data[1] != SIZE) begin
      report_error($sformatf(
                   "offset %0d: rail %0d not idle before the release (RAMP_STATE 0x%08h, RAMP_TOKENS 0x%0h)",
                   offset,
                   rail,
                   data[0],
                   data[1]
                   ));
    end
    u_rail.set_override(core, 1'b1, 10);
    wait_cycles(10);
    u_rail.set_override(core, 1'b1, 0);

    // Catch the release request as it rises
    waited = 0;
    while (!u_dut.droop_ramp.req[core] && waited < 2 * RELEASE + 100) begin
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
    crossed = cycle;
    wait_cycles(1);
    u_rail.set_override(core, 1'b1, 0);

    // The request drops before its grant and stays low for two cycles
    grants = 0;
    dropped = 0;
    for (int n = 0; n < int'(WATCH); n++) begin
      @(negedge clk);
      if (u_dut.droop_ramp.grant[core]) grants++;
      if (!u_dut.droop_ramp.req[core] && dropped == 0) dropped = cycle;
    end
    $display("tb: offset %0d: request in cycle %0d, crossing in cycle %0d, request low in cycle %0d",
             offset, raised, crossed, dropped);
    if (grants != 0) begin
      report_error($sformatf(
                   "offset %0d: %0d grants of a request that a crossing overtook", offset, grants));
    end
    if (dropped == 0 || dropped > crossed + 2) begin
      report_error($sformatf(
                   "offset %0d: request still high %0d cycles after the crossing",
                   offset,
                   dropped == 0 ? WATCH : dropped - crossed
                   ));
    end
    if (!issue_throttle[core]) report_error($sformatf("offset %0d: throttle released", offset));

    // Neither charged nor holding a slot
    u_apb.read_burst(addrs, data, sampled);
    $display("tb: offset %0d: cycle %0d RAMP_STATE[%0d] 0x%08h, RAMP_TOKENS[%0d] 0x%0h", offset,
             sampled[0], rail, data[0], rail, data[1]);
    if (data[0][11:8] != 0) begin
      report_error($sformatf(
                   "offset %0d: %0d slots in use after a withdrawn request", offset, data[0][11:8]));
    end
    if (data[1] != SIZE) begin
      report_error($sformatf(
                   "offset %0d: tokens 0x%0h after a withdrawn request, expected a full bucket 0x%0h",
                   offset,
                   data[1],
                   SIZE
                   ));
    end

    // A new request after the release time releases throttle and is charged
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
      u_apb.read_burst(addrs, data, sampled);
      if (data[0][11:8] != 1 || data[1] >= SIZE) begin
        report_error($sformatf(
                     "offset %0d: the granted release shows RAMP_STATE 0x%08h and tokens 0x%0h",
                     offset,
                     data[0],
                     data[1]
                     ));
      end
    end
  end
  u_droop.report("withdraw");
  u_rail.release_overrides();
endtask

// Count the clock requests of a set of cores logged from an index on, and the highest level
function automatic int unsigned clock_rises_of(logic [NUM_CORES-1:0] cores, int unsigned from_index,
                                               output int unsigned highest);
  int unsigned count;
  count   = 0;
  highest = 0;
  for (int i = int'(from_index); i < clock_rise_cycle.size(); i++) begin
    if (!cores[clock_rise_core[i]]) continue;
    count++;
    if (clock_rise_level[i] > highest) highest = clock_rise_level[i];
  end
  return count;
endfunction

// Cores of one rail
function automatic logic [NUM_CORES-1:0] rail_cores(int unsigned rail);
  logic [NUM_CORES-1:0] cores;
  cores = '0;
  for (int c = 8 * rail; c < 8 * rail + 8 && c < core_count; c++) cores[c] = 1'b1;
  return cores;
endfunction

// Read STATUS.INIT_DONE
task automatic read_init_done(output bit done);
  logic [31:0] data;
  u_apb.read(REG_STATUS, data);
  done = data[STATUS_INIT_DONE];
endtask

// Reset, program every table and enable the loop without waiting for the initialization
task automatic start_without_wait();
  apply_reset();
  program_op_table();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  clear_request_log();
  enable_loop();
endtask

// Regulator and clock handshake faults during the initialization
task automatic test_seq_init_faults();
  localparam int unsigned CORE = 1;
  logic [31:0] data;
  logic [NUM_CORES-1:0] rail0;
  longint unsigned cleared;
  int unsigned mark;
  int unsigned highest;
  int unsigned count;
  int unsigned reissue;
  bit done;

  rail0 = rail_cores(0);
  set_equal_load(200);

  // Rail 0's regulator never answers the first request of the initialization
  $display("tb: rail 0 regulator silent from the first enable");
  u_vreg.mode[0] = DEV_NEVER_ACK;
  start_without_wait();

  // Long enough for the other rails' full-range slew and clock step
  wait_cycles(2 * SEQ_VREG_TIMEOUT + 8000);
  u_apb.read(REG_VREG_FAULT, data);
  if (!data[0]) report_error("VREG_FAULT.TIMEOUT[0] not set by the initialization's request");
  u_apb.read(rail_reg(0, RAIL_VCODE), data);
  if (!data[16]) report_error("RAIL_VCODE[0].FAULT not set");
  read_init_done(done);
  if (done) report_error("STATUS.INIT_DONE set while rail 0 has not reached the top voltage");
  count = clock_rises_of(rail0, 0, highest);
  if (count != 0) report_error($sformatf("%0d clock requests on rail 0 before its voltage", count));
  if (NUM_RAILS > 1) begin
    count = clock_rises_of(~rail0, 0, highest);
    $display("tb: %0d clock requests on the other rails, highest level %0d", count, highest);
    if (count == 0) report_error("no clock request on the rails whose regulators answer");
  end
  foreach (vreg_rise_cycle[i]) begin
    if (vreg_rise_rail[i] == 0 && vreg_rise_code[i] != level_vmin(TOP_LEVEL)) begin
      report_error($sformatf(
                   "rail 0 asked for code %0d, expected the top voltage %0d",
                   vreg_rise_code[i],
                   level_vmin(
                       TOP_LEVEL
                   )
                   ));
    end
  end

  // Mend it and clear the fault: the request is issued again and the initialization ends
  u_vreg.mode[0] = DEV_NORMAL;
  mark = vreg_rise_cycle.size();
  u_apb.write(REG_VREG_FAULT, 32'hFFFF);
  cleared = cycle;
  $display("tb: cycle %0d rail 0 fault cleared", cleared);
  wait_init_done(40000);
  reissue = 0;
  for (int i = int'(mark); i < vreg_rise_cycle.size(); i++) begin
    if (vreg_rise_rail[i] != 0) continue;
    reissue++;
    if (reissue == 1 && vreg_rise_code[i] != level_vmin(TOP_LEVEL)) begin
      report_error($sformatf(
                   "rail 0 re-issued code %0d, expected %0d", vreg_rise_code[i], level_vmin(
                   TOP_LEVEL)));
    end
  end
  if (reissue == 0) report_error("rail 0 request not issued again after the clear");
  for (int i = 0; i < clock_rise_cycle.size(); i++) begin
    if (rail0[clock_rise_core[i]] && clock_rise_cycle[i] < cleared) begin
      report_error($sformatf("core %0d clock request before the clear", clock_rise_core[i]));
    end
  end
  u_apb.read(REG_VREG_FAULT, data);
  if (data[0]) report_error("VREG_FAULT.TIMEOUT[0] still set after the re-issue");

  // Core 1's clock generator never answers its initial request
  $display("tb: core %0d clock generator silent from the first enable", CORE);
  u_clkgen.mode[CORE] = DEV_NEVER_ACK;
  start_without_wait();
  wait_cycles(2 * SEQ_CLK_TIMEOUT + 6000);
  u_apb.read(REG_CLK_TIMEOUT, data);
  if (!data[CORE]) report_error("CLK_TIMEOUT of core 1 not set by its initial request");
  read_core_level(CORE, data);
  $display("tb: cycle %0d core %0d level word 0x%08h, rail 0 regulator target %0d", cycle, CORE,
           data, u_vreg.target_code[0]);
  if (!data[28]) report_error("CORE_LEVEL[1].FAULT not set");
  if (data[7:4] != TOP_LEVEL) begin
    report_error($sformatf(
                 "core %0d ceiling %0d after a timed-out request, expected %0d",
                 CORE,
                 data[7:4],
                 TOP_LEVEL
                 ));
  end

  // The faulted core keeps rail 0 at the top voltage and is never raised
  mark = clock_rise_cycle.size();
  repeat (4 * PERIOD_CYCLES) begin
    @(negedge clk);
    if (u_vreg.target_code[0] < level_vmin(TOP_LEVEL) || u_vreg.voltage[0] < level_vmin(
            TOP_LEVEL
        ) * VRAIL_PER_VCODE) begin
      report_error($sformatf(
                   "rail 0 below the top voltage with core %0d's clock unknown (target %0d)",
                   CORE,
                   u_vreg.target_code[0]
                   ));
      break;
    end
  end
  count = clock_rises_of(one_core(CORE), mark, highest);
  if (count != 0) report_error($sformatf("core %0d asked %0d times while faulted", CORE, count));

  // Mend it and clear: the initial request is sent again and the core follows the loop
  u_clkgen.mode[CORE] = DEV_NORMAL;
  mark = clock_rise_cycle.size();
  u_apb.write(REG_CLK_TIMEOUT, 32'(1 << CORE));
  u_apb.write(REG_CLK_STRAY, 32'(1 << CORE));
  cleared = cycle;
  wait_init_done(40000);
  wait_periods(6);
  count = 0;
  for (int i = int'(mark); i < clock_rise_cycle.size(); i++) begin
    if (clock_rise_core[i] != CORE) continue;
    count++;
    if (count == 1 && clock_rise_level[i] != init_level) begin
      report_error($sformatf(
                   "core %0d re-issued level %0d, expected the initial level %0d",
                   CORE,
                   clock_rise_level[i],
                   init_level
                   ));
    end
  end
  if (count == 0) report_error($sformatf("core %0d request not issued again", CORE));
  read_core_level(CORE, data);
  if (data[28]) report_error("CORE_LEVEL[1].FAULT still set after the clear");
  if (!clkgen_req[CORE] && !clkgen_ack[CORE] && data[3:0] != u_clkgen.level[CORE]) begin
    report_error($sformatf(
                 "core %0d level %0d, the clock generator runs at %0d",
                 CORE,
                 data[3:0],
                 u_clkgen.level[CORE]
                 ));
  end
  $display("tb: cycle %0d core %0d at level %0d after the clear", cycle, CORE, data[3:0]);
endtask

// Cycles of the sequencer's slew wait over the whole table range, and some to spare
localparam int unsigned SEQ_SLEW_MARGIN = 4000;

// Clock handshake fault while a rail lowers frequencies, then a regulator fault while it raises
task automatic test_seq_fault_moves();
  localparam int unsigned CORE = 1;
  localparam int unsigned RAISED = 2;
  localparam int unsigned MIDDLE = 8;
  localparam int unsigned LOWER = 5;
  localparam int unsigned HIGHER = 10;
  logic [31:0] data;
  logic [NUM_CORES-1:0] rail0;
  int unsigned mark;
  int unsigned count;
  int unsigned code;
  int unsigned low_code;
  int unsigned reissue;
  longint unsigned asked;
  longint unsigned waited;
  bit quiet;

  rail0 = rail_cores(0);
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  wait_periods(4);
  for (int c = 0; c < 8; c++) set_core_limits(c, MIDDLE, MIDDLE);
  wait_devices_quiet(40000, quiet);
  if (!quiet) report_error("devices still busy with rail 0 pinned");

  // The sequencer's own slew wait can outlast the regulator's slew by the whole range
  wait_cycles(SEQ_SLEW_MARGIN);
  for (int c = 0; c < 8; c++) begin
    if (u_clkgen.level[c] != MIDDLE)
      report_error($sformatf("core %0d at level %0d, expected %0d", c, u_clkgen.level[c], MIDDLE));
  end

  // Core 1's decrease times out while core 2's raise holds the rail in its decrease phase
  $display("tb: cycle %0d core %0d clock generator silent, lowered to %0d, core %0d raised to %0d",
           cycle, CORE, LOWER, RAISED, HIGHER);
  u_clkgen.mode[CORE] = DEV_NEVER_ACK;
  clear_request_log();
  set_core_limits(CORE, LOWER, LOWER);
  set_core_limits(RAISED, HIGHER, HIGHER);
  wait_cycles(2 * SEQ_CLK_TIMEOUT);
  u_apb.read(REG_CLK_TIMEOUT, data);
  if (!data[CORE]) report_error("CLK_TIMEOUT of core 1 not set by its decrease");
  read_core_level(CORE, data);
  $display("tb: cycle %0d core %0d level word 0x%08h, device level %0d, rail 0 target %0d", cycle,
           CORE, data, u_clkgen.level[CORE], u_vreg.target_code[0]);
  if (!data[28]) report_error("CORE_LEVEL[1].FAULT not set");
  if (data[7:4] < MIDDLE) begin
    report_error($sformatf(
                 "core %0d ceiling %0d below the level %0d it may still run at", CORE, data[7:4],
                 MIDDLE));
  end

  // The other core is raised, the faulted one is not, and the rail keeps its voltage
  mark = clock_rise_cycle.size();
  repeat (SEQ_SLEW_MARGIN) begin
    @(negedge clk);
    if (u_clkgen.level[RAISED] == HIGHER) break;
    if (u_vreg.target_code[0] < level_vmin(MIDDLE)) begin
      report_error($sformatf(
                   "rail 0 set to code %0d below core %0d's need %0d",
                   u_vreg.target_code[0],
                   CORE,
                   level_vmin(
                       MIDDLE
                   )
                   ));
      break;
    end
  end
  if (u_clkgen.level[RAISED] != HIGHER) begin
    report_error($sformatf(
                 "core %0d at level %0d beside the faulted core, expected %0d",
                 RAISED,
                 u_clkgen.level[RAISED],
                 HIGHER
                 ));
  end
  foreach (clock_rise_cycle[i]) begin
    if (clock_rise_core[i] == CORE && clock_rise_level[i] > clock_rise_from[i]) begin
      report_error($sformatf("core %0d raised while faulted", CORE));
    end
  end

  // Mend and clear: the decrease is sent again
  u_clkgen.mode[CORE] = DEV_NORMAL;
  mark = clock_rise_cycle.size();
  u_apb.write(REG_CLK_TIMEOUT, 32'(1 << CORE));
  u_apb.write(REG_CLK_STRAY, 32'(1 << CORE));
  wait_devices_quiet(40000, quiet);
  if (!quiet) report_error("devices still busy after the clock fault was cleared");
  wait_cycles(SEQ_SLEW_MARGIN);
  count = 0;
  for (int i = int'(mark); i < clock_rise_cycle.size(); i++) begin
    if (clock_rise_core[i] != CORE) continue;
    count++;
    if (count == 1 && clock_rise_level[i] != LOWER) begin
      report_error($sformatf(
                   "core %0d re-issued level %0d, expected %0d", CORE, clock_rise_level[i], LOWER));
    end
  end
  if (count == 0) report_error($sformatf("core %0d decrease not issued again", CORE));
  read_core_level(CORE, data);
  if (data[28]) report_error("CORE_LEVEL[1].FAULT still set after the clear");
  if (u_clkgen.level[CORE] != LOWER) begin
    report_error($sformatf(
                 "core %0d at level %0d after the clear, expected %0d",
                 CORE,
                 u_clkgen.level[CORE],
                 LOWER
                 ));
  end

  // Rail 0's regulator stops answering, then every core of the rail is raised to the top
  $display("tb: cycle %0d rail 0 regulator silent, rail 0 raised to level %0d", cycle, TOP_LEVEL);
  u_vreg.mode[0] = DEV_NEVER_ACK;
  clear_request_log();
  low_code = u_vreg.target_code[0];
  for (int c = 0; c < 8; c++) set_core_limits(c, TOP_LEVEL, TOP_LEVEL);
  wait_cycles(2 * SEQ_VREG_TIMEOUT + 2 * PERIOD_CYCLES);
  u_apb.read(REG_VREG_FAULT, data);
  if (!data[0]) report_error("VREG_FAULT.TIMEOUT[0] not set by the increase");
  u_apb.read(rail_reg(0, RAIL_VCODE), data);
  if (!data[16]) report_error("RAIL_VCODE[0].FAULT not set");
  code = 0;
  asked = 0;
  foreach (vreg_rise_cycle[i]) begin
    if (vreg_rise_rail[i] == 0 && code == 0) begin
      code  = vreg_rise_code[i];
      asked = vreg_rise_cycle[i];
    end
  end
  $display("tb: rail 0 asked for code %0d in cycle %0d, from %0d", code, asked, low_code);
  if (code != level_vmin(TOP_LEVEL)) begin
    report_error($sformatf(
                 "rail 0 asked for code %0d, expected the top level's %0d", code, level_vmin(
                 TOP_LEVEL)));
  end

  // The increase comes before every raise of the sequence, so none may follow it
  foreach (clock_rise_cycle[i]) begin
    if (rail0[clock_rise_core[i]] && clock_rise_level[i] > clock_rise_from[i]) begin
      report_error($sformatf(
                   "core %0d raised to level %0d in cycle %0d on a rail whose increase timed out",
                   clock_rise_core[i],
                   clock_rise_level[i],
                   clock_rise_cycle[i]
                   ));
    end
  end

  // Mend and clear: the same code is asked again, then rail 0's cores rise
  u_vreg.mode[0] = DEV_NORMAL;
  mark = vreg_rise_cycle.size();
  u_apb.write(REG_VREG_FAULT, 32'hFFFF);
  waited = 0;
  do begin
    wait_cycles(16);
    waited += 16;
    quiet = 1'b1;
    for (int c = 0; c < 8; c++) quiet &= (u_clkgen.level[c] == TOP_LEVEL);
  end while (!quiet && waited < 4 * SEQ_SLEW_MARGIN);
  reissue = 0;
  for (int i = int'(mark); i < vreg_rise_cycle.size(); i++) begin
    if (vreg_rise_rail[i] != 0) continue;
    reissue++;
    if (reissue == 1 && vreg_rise_code[i] != code) begin
      report_error($sformatf(
                   "rail 0 re-issued code %0d, expected %0d", vreg_rise_code[i], code));
    end
  end
  if (reissue == 0) report_error("rail 0 request not issued again after the clear");
  for (int c = 0; c < 8; c++) begin
    if (u_clkgen.level[c] != TOP_LEVEL) begin
      report_error($sformatf("core %0d at level %0d after the clear, expected %0d", c,
                             u_clkgen.level[c], TOP_LEVEL));
    end
  end
  $display("tb: cycle %0d rail 0 at code %0d with its cores at level %0d", cycle,
           u_vreg.target_code[0], u_clkgen.level[0]);
endtask

// First enable with hot cores and cores under a persisting droop on every rail
task automatic test_seq_init_caps();
  localparam int unsigned TRIP_LEVEL = 2;
  localparam int unsigned PERSIST = 2000;
  localparam int unsigned ENABLE_CAP = 5;
  localparam int unsigned SETTLE_AFTER_FALL = 2 * CLKGEN_RELOCK;
  logic [NUM_CORES-1:0] hot;
  logic [NUM_CORES-1:0] drooping;
  logic [NUM_CORES-1:0] seen_req;
  logic [31:0] data;
  int unsigned limit;
  int unsigned cap_before[NUM_CORES];
  int unsigned cap_older[NUM_CORES];
  int unsigned first_level[NUM_CORES];
  longint unsigned cap_fall[NUM_CORES];
  longint unsigned enabled;
  longint unsigned start;
  int unsigned level;
  int unsigned allowed;
  int unsigned errors_before;
  bit tripped;
  bit done;

  hot = '0;
  drooping = '0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    hot[8*r+1] = 1'b1;
    drooping[8*r+2] = 1'b1;
  end
  set_equal_load(200);
  apply_reset();
  program_op_table();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);

  // Trip the hot cores above every other core's temperature
  limit = 0;
  for (int c = 0; c < core_count; c++) begin
    u_apb.read(core_reg(c, CORE_TEMP), data);
    if (data[9:0] > limit) limit = data[9:0];
  end
  limit += 40;
  u_apb.write(REG_THERM_TRIP, 32'(TRIP_LEVEL << 16) | limit);
  for (int c = 0; c < core_count; c++) if (hot[c]) u_plant.sensor_offset_c[c] = 40.0;
  start = cycle;
  do begin
    wait_cycles(64);
    tripped = 1'b1;
    for (int c = 0; c < core_count; c++) begin
      if (!hot[c]) continue;
      u_apb.read(core_reg(c, CORE_TEMP), data);
      tripped &= data[16];
    end
  end while (!tripped && cycle - start < 20 * SENSOR_PERIOD);
  if (!tripped) report_error("hot cores not tripped before the enable");
  $display("tb: cycle %0d hot cores 0x%0h tripped at limit %0d, trip level %0d", cycle, hot, limit,
           TRIP_LEVEL);

  // Hold a droop on the other cores until their caps are just above the trip level
  program_droop(6, 4, 15, 15, PERSIST, 16'hFFFF);
  for (int c = 0; c < core_count; c++) if (drooping[c]) u_rail.set_override(c, 1'b1, 10);
  start = cycle;
  do @(negedge clk); while (u_droop.cap[2] > ENABLE_CAP && cycle - start < 20 * (PERSIST + 1));
  if (u_droop.cap[2] > ENABLE_CAP) report_error("droop cap of core 2 did not fall");
  $display("tb: cycle %0d drooping cores 0x%0h at cap %0d", cycle, drooping, u_droop.cap[2]);

  // Enable, then follow every clock request against the caps of its cycle
  clear_request_log();
  for (int c = 0; c < core_count; c++) begin
    cap_before[c]  = u_droop.cap[c];
    cap_older[c]   = u_droop.cap[c];
    first_level[c] = 99;
    cap_fall[c]    = 0;
  end
  seen_req = clkgen_req;
  enable_loop();
  enabled = cycle;
  errors_before = error_count;
  done = 1'b0;
  start = cycle;
  while (cycle - start < 40000 && !(done && cycle - start > 12 * (PERSIST + 1))) begin
    @(negedge clk);
    for (int c = 0; c < core_count; c++) begin
      if (clkgen_req[c] && !seen_req[c]) begin
        level = clk_code_level(clkgen_code[c*CLK_CODE_W+:CLK_CODE_W]);
        allowed = TOP_LEVEL;
        if (hot[c]) allowed = TRIP_LEVEL;
        if (drooping[c]) allowed = cap_older[c];
        if (first_level[c] == 99) first_level[c] = level;
        if (level > allowed && error_count < errors_before + 10) begin
          report_error($sformatf(
                       "core %0d asked for level %0d in cycle %0d, cap %0d", c, level, cycle, allowed
                       ));
        end
      end

      // The device may run above a droop cap only for one handshake after the cap falls
      if (u_droop.cap[c] < cap_before[c]) cap_fall[c] = cycle;
      if (u_clkgen.level[c] > u_droop.cap[c] && cycle > cap_fall[c] + SETTLE_AFTER_FALL &&
          done && error_count < errors_before + 10) begin
        report_error($sformatf(
                     "core %0d runs at level %0d, droop cap %0d since cycle %0d",
                     c,
                     u_clkgen.level[c],
                     u_droop.cap[c],
                     cap_fall[c]
                     ));
      end
      if (hot[c] && u_clkgen.level[c] > TRIP_LEVEL && first_level[c] != 99 && !clkgen_req[c] &&
          error_count < errors_before + 10) begin
        report_error($sformatf(
                     "tripped core %0d runs at level %0d", c, u_clkgen.level[c]));
      end
      cap_older[c]  = cap_before[c];
      cap_before[c] = u_droop.cap[c];
    end
    seen_req = clkgen_req;
    if (!done && (cycle - start) % 256 == 0) read_init_done(done);
  end
  if (!done) report_error("STATUS.INIT_DONE never set under the caps");
  $display("tb: cycle %0d clock requests followed for %0d cycles after the enable", cycle,
           cycle - enabled);

  // The initial requests: the initial level lowered to each core's caps
  for (int c = 0; c < core_count; c++) begin
    $display("tb: core %0d first request level %0d%s%s", c, first_level[c], hot[c] ? ", tripped" :
             "", drooping[c] ? ", under droop" : "");
    if (first_level[c] == 99) begin
      report_error($sformatf("core %0d got no initial request", c));
    end else if (hot[c] && first_level[c] != TRIP_LEVEL) begin
      report_error($sformatf(
                   "tripped core %0d set to level %0d, expected %0d", c, first_level[c], TRIP_LEVEL
                   ));
    end else if (drooping[c] && first_level[c] >= init_level) begin
      report_error($sformatf(
                   "core %0d under droop set to level %0d, at or above the initial level %0d",
                   c,
                   first_level[c],
                   init_level
                   ));
    end else if (!hot[c] && !drooping[c] && first_level[c] != init_level) begin
      report_error($sformatf(
                   "core %0d set to level %0d, expected the initial level %0d",
                   c,
                   first_level[c],
                   init_level
                   ));
    end
  end
  for (int c = 0; c < core_count; c++) begin
    if (drooping[c] && u_droop.cap[c] != 0)
      report_error($sformatf("core %0d droop cap %0d, expected 0 by now", c, u_droop.cap[c]));
  end

  // Release both and let the loop raise the cores
  for (int c = 0; c < core_count; c++) u_plant.sensor_offset_c[c] = 0.0;
  u_rail.release_overrides();
endtask
