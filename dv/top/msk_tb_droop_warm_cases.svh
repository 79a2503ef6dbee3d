// Droop caps through a reset of the block alone

// Slots that a reset of the block alone holds busy, in cycles after the reset
localparam int unsigned WARM_CAP_HOLD = 32'hFFFF;

// First cycle with issue_throttle low after it was last high, per core, at the port
longint unsigned warm_cap_throttle_low[NUM_CORES];

initial for (int c = 0; c < NUM_CORES; c++) warm_cap_throttle_low[c] = 0;

always @(posedge clk) begin
  for (int c = 0; c < core_count; c++) begin
    if (issue_throttle[c]) warm_cap_throttle_low[c] = 0;
    else if (warm_cap_throttle_low[c] == 0) warm_cap_throttle_low[c] = cycle;
  end
end

// CORE_DROOP word of the droop chapter, with stretch and hold equal as at the top
function automatic logic [31:0] warm_cap_word(int unsigned cap, bit stretch, bit throttle,
                                              int unsigned escalations);
  logic [31:0] word;
  word = '0;
  word[3:0] = 4'(cap);
  word[4] = stretch;
  word[5] = throttle;
  word[6] = stretch;
  word[7] = stretch || throttle || cap != 15;
  word[15:8] = 8'(escalations);
  return word;
endfunction

// Pin every core's floor and ceiling to one level
task automatic pin_all_cores(int unsigned level);
  for (int c = 0; c < core_count; c++) set_core_limits(c, level, level);
endtask

// Escalated caps kept through a reset of the block alone, released one granted step at a time,
// and set to 15 by a power-on reset
task automatic test_droop_warm_cap();
  localparam int unsigned PIN = 10;
  localparam int unsigned PERSIST = 200;
  localparam int unsigned RELEASE = 100;
  localparam int unsigned SLOT = 300;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned WARM_INIT_LEVEL = 12;
  localparam int unsigned DROOP_AFTER_INIT = 3000;
  localparam int unsigned RELEASE_LIMIT = 40000;
  int unsigned escalated[3];
  int unsigned steps[3];
  int unsigned kept[3];
  int unsigned seen_cap[3];
  int unsigned rises[3];
  longint unsigned before_rise[3];
  longint unsigned last_rise_before[NUM_RAILS];
  longint unsigned last_rise_at[NUM_RAILS];
  bit is_escalated[NUM_CORES];
  int unsigned first_level[NUM_CORES];
  int unsigned requests_held[NUM_CORES];
  longint unsigned hist_cycle[$];
  int unsigned hist_core[$];
  int unsigned hist_cap[$];
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  logic [31:0] word;
  logic [31:0] expected;
  logic [31:0] read_word;
  longint unsigned stretch_at;
  longint unsigned released;
  longint unsigned free_from;
  longint unsigned enabled;
  longint unsigned init_seen;
  longint unsigned droop_cleared;
  longint unsigned transfers_before;
  longint unsigned fall;
  int unsigned rail;
  int unsigned level;
  int unsigned allowed;
  int unsigned n;
  bit quiet;
  bit done;
  bit pinned;

  // Cores 2, 1 and 9 escalate three, two and one times, every other core stays at cap 15
  escalated = '{2, 1, 9};
  steps = '{3, 2, 1};
  for (int c = 0; c < core_count; c++) is_escalated[c] = 1'b0;
  foreach (escalated[k]) is_escalated[escalated[k]] = 1'b1;

  // Bring up and pin every core, so that nothing but the droop moves a clock
  set_equal_load(200);
  bring_up(6.0 * NUM_CORES);
  pin_all_cores(PIN);
  wait_devices_quiet(40000, quiet);
  if (!quiet) report_error("devices still busy after pinning every core");
  foreach (escalated[k]) begin
    if (u_clkgen.level[escalated[k]] != PIN) begin
      report_error($sformatf("core %0d at level %0d before the droop, expected %0d",
                             escalated[k], u_clkgen.level[escalated[k]], PIN));
    end
  end
  program_droop(6, 4, 9, 7, PERSIST, RELEASE);
  u_droop.clear_tallies();

  // Start the droops one persistence time apart, so that the three escalate different depths
  $display("tb: cycle %0d droop at code 10 on core 2, then core 1, then core 9", cycle);
  u_rail.set_override(2, 1'b1, 10);
  wait_cycles(PERSIST + 1);
  u_rail.set_override(1, 1'b1, 10);
  wait_cycles(PERSIST + 1);
  u_rail.set_override(9, 1'b1, 10);
  stretch_at = cycle;
  while (u_droop.escalations[9] == 0 && cycle < stretch_at + 2 * PERSIST) @(negedge clk);
  wait_cycles(100);

  // Check each cap against the chapter: one below the level it follows for each escalation
  foreach (escalated[k]) begin
    kept[k] = PIN - steps[k];
    expected = warm_cap_word(kept[k], 1'b1, 1'b1, steps[k]);
    u_apb.read(core_reg(escalated[k], CORE_DROOP), read_word);
    $display("tb: cycle %0d core %0d CORE_DROOP 0x%04h before the reset, expected 0x%04h", cycle,
             escalated[k], read_word[15:0], expected[15:0]);
    if (read_word[15:0] != expected[15:0]) begin
      report_error($sformatf("CORE_DROOP[%0d] 0x%04h in the droop, expected 0x%04h",
                             escalated[k], read_word[15:0], expected[15:0]));
    end
    if (u_droop.cap[escalated[k]] != kept[k]) begin
      report_error($sformatf("droop model has cap %0d on core %0d, expected %0d",
                             u_droop.cap[escalated[k]], escalated[k], kept[k]));
    end
  end

  // Reset the block alone in the middle of the droop
  warm_reset(RESET_CYCLES, "escalated droop");
  released = cycle;
  free_from = released + WARM_CAP_HOLD;
  after_warm_reset();
  u_droop.grant_limit = 3 * WARM_CAP_HOLD;

  // Read the caps, levels and slots from the first cycle after the reset
  addrs = new[10];
  foreach (escalated[k]) begin
    addrs[k] = core_reg(escalated[k], CORE_DROOP);
    addrs[3+k] = core_reg(escalated[k], CORE_LEVEL);
  end
  addrs[6] = core_reg(0, CORE_DROOP);
  addrs[7] = core_reg(8, CORE_DROOP);
  addrs[8] = rail_reg(0, RAMP_STATE);
  addrs[9] = rail_reg(1, RAMP_STATE);
  transfers_before = u_apb.transfers;
  u_apb.read_burst(addrs, data, sampled);
  $display("tb: cycle %0d first read after the reset released in cycle %0d sampled in cycle %0d",
           cycle, released, sampled[0]);
  if (u_apb.transfers != transfers_before + addrs.size()) begin
    report_error("the reads from the first cycle after the reset did not all complete");
  end
  foreach (escalated[k]) begin
    expected = warm_cap_word(kept[k], 1'b0, 1'b1, 0);
    $display("tb: core %0d CORE_DROOP 0x%04h after the reset, expected 0x%04h", escalated[k],
             data[k][15:0], expected[15:0]);
    if (data[k][15:0] != expected[15:0]) begin
      report_error($sformatf("CORE_DROOP[%0d] 0x%04h after the reset of the block, expected 0x%04h",
                             escalated[k], data[k][15:0], expected[15:0]));
    end
    if (data[3+k][3:0] != 15 || data[3+k][7:4] != 15) begin
      report_error($sformatf("CORE_LEVEL[%0d] level %0d ceiling %0d after the reset, expected 15",
                             escalated[k], data[3+k][3:0], data[3+k][7:4]));
    end
  end
  for (int i = 6; i < 8; i++) begin
    if (data[i][15:0] != 16'h000F) begin
      report_error($sformatf("CORE_DROOP of a core without droop 0x%04h after the reset",
                             data[i][15:0]));
    end
  end
  for (int i = 8; i < 10; i++) begin
    if (data[i][11:8] != 15) begin
      report_error($sformatf("RAMP_STATE[%0d] %0d slots in use after the reset, expected 15",
                             i - 8, data[i][11:8]));
    end
  end

  // Every core keeps its own cap
  for (int c = 0; c < core_count; c++) begin
    u_apb.read(core_reg(c, CORE_DROOP), read_word);
    allowed = 15;
    foreach (escalated[k]) if (escalated[k] == c) allowed = kept[k];
    if (read_word[3:0] != allowed) begin
      report_error($sformatf("CORE_DROOP[%0d] cap %0d after the reset, expected %0d", c,
                             read_word[3:0], allowed));
    end
  end

  // Program as software does after the reset, with the droop still present
  program_op_table();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  program_droop(6, 4, 9, 7, 16'hFFFF, RELEASE);
  program_ramp(1, SLOT, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  u_droop.grant_limit = 3 * WARM_CAP_HOLD;
  load_bank(BANK_CHAR);
  wait (vreg_ack == '0 && clkgen_ack == '0);
  wait_cycles(4);
  clear_device_faults();

  // Enable with an initial level above every kept cap
  init_level = WARM_INIT_LEVEL;
  clear_request_log();
  enable_loop();
  enabled = cycle;

  // Follow the caps, slots and initialization until every cap is back at 15
  addrs = new[8];
  foreach (escalated[k]) addrs[k] = core_reg(escalated[k], CORE_DROOP);
  addrs[3] = rail_reg(0, RAMP_STATE);
  addrs[4] = rail_reg(1, RAMP_STATE);
  addrs[5] = core_reg(0, CORE_DROOP);
  addrs[6] = core_reg(8, CORE_DROOP);
  addrs[7] = REG_STATUS;
  foreach (escalated[k]) begin
    seen_cap[k] = kept[k];
    rises[k] = 0;
    before_rise[k] = enabled;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    last_rise_before[r] = 0;
    last_rise_at[r] = 0;
  end
  init_seen = 0;
  droop_cleared = 0;
  pinned = 1'b0;
  done = 1'b0;
  while (!done && cycle < free_from + RELEASE_LIMIT) begin
    u_apb.read_burst(addrs, data, sampled);

    // Pin the levels once the initialization is done, and end the droop some time later
    if (init_seen == 0 && data[7][STATUS_INIT_DONE]) begin
      init_seen = sampled[7];
      $display("tb: cycle %0d initialization done after the reset", init_seen);
      for (int k = 0; k < 3; k++) begin
        read_core_level(escalated[k], read_word);
        $display("tb: core %0d CORE_LEVEL level %0d committed %0d at the end of the initialization",
                 escalated[k], read_word[3:0], read_word[11:8]);
        if (read_word[3:0] != 0 || read_word[11:8] > kept[k]) begin
          report_error($sformatf(
                       "core %0d at level %0d committed %0d after the initialization, expected 0 and at most %0d",
                       escalated[k], read_word[3:0], read_word[11:8], kept[k]));
        end
      end
      pin_all_cores(PIN);
      pinned = 1'b1;
      wait_cycles(8);
      foreach (escalated[k]) begin
        read_core_level(escalated[k], read_word);
        if (read_word[11:8] != kept[k]) begin
          report_error($sformatf("core %0d committed %0d under floor and ceiling %0d, expected the cap %0d",
                                 escalated[k], read_word[11:8], PIN, kept[k]));
        end
      end
    end
    if (init_seen != 0 && droop_cleared == 0 && cycle >= init_seen + DROOP_AFTER_INIT) begin
      foreach (escalated[k]) u_rail.set_override(escalated[k], 1'b1, 0);
      droop_cleared = cycle;
      $display("tb: cycle %0d droop ends, the slots of the reset free in cycle %0d", cycle,
               free_from + 1);
    end

    // Check each escalated cap
    done = droop_cleared != 0;
    foreach (escalated[k]) begin
      rail = escalated[k] / 8;
      hist_cycle.push_back(sampled[k]);
      hist_core.push_back(escalated[k]);
      hist_cap.push_back(data[k][3:0]);
      if (data[k][15:8] != 0) begin
        report_error($sformatf("CORE_DROOP[%0d] shows %0d escalations after the reset",
                               escalated[k], data[k][15:8]));
      end
      if (data[k][3:0] < seen_cap[k]) begin
        report_error($sformatf("core %0d cap fell from %0d to %0d in cycle %0d without a droop",
                               escalated[k], seen_cap[k], data[k][3:0], sampled[k]));
      end else if (data[k][3:0] > seen_cap[k]) begin
        fall = warm_cap_throttle_low[escalated[k]];
        $display("tb: core %0d cap %0d -> %0d between cycles %0d and %0d, throttle low from %0d, %0d slots in use",
                 escalated[k], seen_cap[k], data[k][3:0], before_rise[k], sampled[k], fall,
                 data[3+rail][11:8]);
        if (data[k][3:0] != seen_cap[k] + 1) begin
          report_error($sformatf("core %0d cap rose by %0d levels between two reads %0d cycles apart",
                                 escalated[k], data[k][3:0] - seen_cap[k],
                                 sampled[k] - before_rise[k]));
        end
        if (sampled[k] <= free_from + RAMP_PIPE + 1) begin
          report_error($sformatf("core %0d cap rose in cycle %0d, while the reset holds every slot until %0d",
                                 escalated[k], sampled[k], free_from));
        end
        if (fall == 0 || fall > sampled[k] || (rises[k] == 0 && sampled[k] + 2 < fall + RELEASE + 2)) begin
          report_error($sformatf("core %0d cap rose by cycle %0d, throttle low from cycle %0d, release time %0d",
                                 escalated[k], sampled[k], fall, RELEASE));
        end
        if (data[3+rail][11:8] == 0) begin
          report_error($sformatf("core %0d cap rose by cycle %0d with no slot of rail %0d in use",
                                 escalated[k], sampled[k], rail));
        end
        if (last_rise_at[rail] != 0 && sampled[k] + 2 < last_rise_before[rail] + SLOT + RAMP_SLOT_GAP) begin
          report_error($sformatf("cap steps of rail %0d by cycles %0d and %0d, within one slot of %0d cycles",
                                 rail, last_rise_at[rail], sampled[k], SLOT));
        end
        last_rise_before[rail] = before_rise[k];
        last_rise_at[rail] = sampled[k];
        rises[k]++;
        seen_cap[k] = data[k][3:0];
      end
      if (sampled[k] <= free_from + RAMP_PIPE + 1 && !data[k][5]) begin
        report_error($sformatf("core %0d throttle released in cycle %0d, while the reset holds every slot",
                               escalated[k], sampled[k]));
      end
      before_rise[k] = sampled[k];
      if (seen_cap[k] != 15 || issue_throttle[escalated[k]]) done = 1'b0;
    end

    // The reset's slots stay in use, and the cores without droop stay free
    for (int r = 0; r < 2; r++) begin
      if (sampled[3+r] + RAMP_PIPE + 1 < free_from && data[3+r][11:8] != 15) begin
        report_error($sformatf("RAMP_STATE[%0d] %0d slots in use in cycle %0d, expected 15 until %0d",
                               r, data[3+r][11:8], sampled[3+r], free_from));
      end
    end
    for (int i = 5; i < 7; i++) begin
      if (data[i][3:0] != 15 || data[i][5]) begin
        report_error($sformatf("CORE_DROOP 0x%04h of a core without droop in cycle %0d",
                               data[i][15:0], sampled[i]));
      end
    end
  end
  $display("tb: cycle %0d caps released, %0d reads each", cycle, hist_cycle.size() / 3);
  foreach (escalated[k]) begin
    $display("tb: core %0d cap %0d after %0d steps from %0d", escalated[k], seen_cap[k], rises[k],
             kept[k]);
    if (seen_cap[k] != 15 || rises[k] != 15 - kept[k]) begin
      report_error($sformatf("core %0d cap %0d after %0d steps from %0d, expected 15 after %0d",
                             escalated[k], seen_cap[k], rises[k], kept[k], 15 - kept[k]));
    end
    fall = warm_cap_throttle_low[escalated[k]];
    if (fall <= free_from + RAMP_PIPE) begin
      report_error($sformatf("core %0d throttle fell in cycle %0d, while the reset holds every slot until %0d",
                             escalated[k], fall, free_from));
    end
    u_droop.note_cap(escalated[k], 15);
  end
  if (!pinned) report_error("initialization never done after the reset");

  // Every clock request of an escalated core: level 0 once before the slots free, then never
  // above the cap of the next read
  for (int c = 0; c < core_count; c++) begin
    first_level[c] = 99;
    requests_held[c] = 0;
  end
  foreach (clock_rise_cycle[i]) begin
    int unsigned core;
    core  = clock_rise_core[i];
    level = clock_rise_level[i];
    if (first_level[core] == 99) first_level[core] = level;
    if (!is_escalated[core]) continue;
    if (clock_rise_cycle[i] <= free_from) begin
      requests_held[core]++;
      if (level != 0) begin
        report_error($sformatf("core %0d sent level %0d in cycle %0d, before any grant after the reset",
                               core, level, clock_rise_cycle[i]));
      end
    end
    allowed = 99;
    foreach (hist_cycle[j]) begin
      if (hist_core[j] == core && hist_cycle[j] >= clock_rise_cycle[i]) begin
        allowed = hist_cap[j];
        break;
      end
    end
    if (level > allowed) begin
      report_error($sformatf("core %0d sent level %0d in cycle %0d, above its droop cap %0d",
                             core, level, clock_rise_cycle[i], allowed));
    end
  end
  for (int c = 0; c < core_count; c++) begin
    if (is_escalated[c]) begin
      $display("tb: core %0d first request level %0d, %0d requests before the slots free", c,
               first_level[c], requests_held[c]);
      if (first_level[c] != 0 || requests_held[c] != 1) begin
        report_error($sformatf("core %0d: %0d requests before the slots free, the first to level %0d, expected one to level 0",
                               c, requests_held[c], first_level[c]));
      end
    end else if (first_level[c] != WARM_INIT_LEVEL) begin
      report_error($sformatf("core %0d without droop first sent level %0d, expected the initial level %0d",
                             c, first_level[c], WARM_INIT_LEVEL));
    end
  end

  // The released cores return to their pinned level
  n = 0;
  do begin
    @(negedge clk);
    n++;
    quiet = 1'b1;
    foreach (escalated[k]) if (u_clkgen.level[escalated[k]] != PIN) quiet = 1'b0;
  end while (!quiet && n < 20 * (SLOT + RAMP_SLOT_GAP));
  wait_devices_quiet(40000, quiet);
  if (!quiet) report_error("devices still busy after the release");
  foreach (escalated[k]) begin
    u_apb.read_check(core_reg(escalated[k], CORE_DROOP), 32'h0000_000F, 32'hFFFF,
                     "CORE_DROOP after the release");
    if (u_clkgen.level[escalated[k]] != PIN) begin
      report_error($sformatf("core %0d at level %0d after the release, expected %0d",
                             escalated[k], u_clkgen.level[escalated[k]], PIN));
    end
  end

  // Escalate again and reset at power-on in the middle of the droop
  program_droop(6, 4, 9, 7, PERSIST, RELEASE);
  program_ramp(8, 0, 32'h7FF_FFFF, 32'hFF_FFFF, 0);
  foreach (escalated[k]) u_rail.set_override(escalated[k], 1'b1, 10);
  stretch_at = cycle;
  while (u_droop.escalations[2] < 2 && cycle < stretch_at + 3 * PERSIST) @(negedge clk);
  wait_cycles(100);
  foreach (escalated[k]) begin
    expected = warm_cap_word(PIN - 2, 1'b1, 1'b1, 2);
    u_apb.read_check(core_reg(escalated[k], CORE_DROOP), expected, 32'hFFFF,
                     "CORE_DROOP before the power-on reset");
  end
  $display("tb: cycle %0d power-on reset in the droop", cycle);
  apply_reset(RESET_CYCLES);
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  transfers_before = u_apb.transfers;
  addrs = new[3];
  foreach (escalated[k]) addrs[k] = core_reg(escalated[k], CORE_DROOP);
  u_apb.read_burst(addrs, data, sampled);
  if (u_apb.transfers != transfers_before + addrs.size()) begin
    report_error("the reads from the first cycle after the power-on reset did not all complete");
  end
  foreach (escalated[k]) begin
    $display("tb: core %0d CORE_DROOP 0x%04h after the power-on reset", escalated[k],
             data[k][15:0]);
    if (data[k][15:0] != 16'h000F || issue_throttle[escalated[k]]) begin
      report_error($sformatf("core %0d CORE_DROOP 0x%04h, throttle %0b after a power-on reset, expected cap 15 and no throttle",
                             escalated[k], data[k][15:0], issue_throttle[escalated[k]]));
    end
  end

  // The initialization then treats them as uncapped cores
  u_rail.release_overrides();
  program_op_table();
  program_defaults(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(6.0 * NUM_CORES));
  load_bank(BANK_CHAR);
  wait (vreg_ack == '0 && clkgen_ack == '0);
  wait_cycles(4);
  clear_device_faults();
  clear_request_log();
  enable_loop();
  wait_init_done(40000);
  for (int c = 0; c < core_count; c++) first_level[c] = 99;
  foreach (clock_rise_cycle[i]) begin
    if (first_level[clock_rise_core[i]] == 99) first_level[clock_rise_core[i]] = clock_rise_level[i];
  end
  n = 0;
  for (int c = 0; c < core_count; c++) begin
    if (first_level[c] != WARM_INIT_LEVEL) begin
      n++;
      if (n <= 8) begin
        report_error($sformatf("core %0d first sent level %0d after the power-on reset, expected %0d",
                               c, first_level[c], WARM_INIT_LEVEL));
      end
    end
  end
  foreach (escalated[k]) begin
    $display("tb: core %0d first request level %0d after the power-on reset", escalated[k],
             first_level[escalated[k]]);
  end
  u_droop.report("droop caps through resets");
endtask
