// Control-path tests for the offline model comparison

// Log predictor updates and estimate commits for the offline schedule check
always @(posedge clk) begin
  if (logging && rst_n && u_dut.budget.pred_valid) $fdisplay(log_fd, "pred %0d", cycle);
  if (logging && rst_n && u_dut.est.window_done) begin
    $fdisplay(log_fd, "commit %0d", cycle);
    log_est_bank("estbank");
    log_est_levels();
  end
end

// Committed levels, ceilings and faults of the sequencer as last logged
level_t [NUM_CORES-1:0] seq_committed_logged;
level_t [NUM_CORES-1:0] seq_ceiling_logged;
logic [NUM_CORES-1:0] seq_core_fault_logged;
logic [NUM_RAILS-1:0] seq_rail_fault_logged;
bit seq_state_logged;

initial seq_state_logged = 1'b0;

// Log them in the first cycle after reset and in every cycle in which they change
always @(posedge clk) begin
  if (!rst_n) begin
    seq_state_logged = 1'b0;
  end else if (logging && (!seq_state_logged ||
                           u_dut.opstate.committed != seq_committed_logged ||
                           u_dut.opstate.ceiling != seq_ceiling_logged ||
                           u_dut.opstate.core_fault != seq_core_fault_logged ||
                           u_dut.opstate.rail_fault != seq_rail_fault_logged)) begin
    seq_committed_logged = u_dut.opstate.committed;
    seq_ceiling_logged = u_dut.opstate.ceiling;
    seq_core_fault_logged = u_dut.opstate.core_fault;
    seq_rail_fault_logged = u_dut.opstate.rail_fault;
    seq_state_logged = 1'b1;
    log_seq_state();
  end
end

// Smallest rail margin of every rail since the last period start
int rail_margin_low[NUM_RAILS];

// Log what the capping loop takes at each period start and shows at its result
always @(posedge clk) begin
  int margin;
  if (logging && rst_n && u_dut.status.period_tick) begin
    log_est_bank("latch");
    log_alloc_flags();
    log_margin_lows();
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    margin = int'($signed(u_dut.railstate.margin[r]));
    if (u_dut.status.period_tick || margin < rail_margin_low[r]) rail_margin_low[r] = margin;
  end
  if (logging && rst_n && u_dut.budget.valid) begin
    log_used_deltas();
    log_capping_results();
  end
end

// Write the committed bank's package power, rail currents and reciprocals
function automatic void log_est_bank(string kind);
  string line;
  line = $sformatf("%s %0d pkg %0d current", kind, cycle, u_dut.est.pkg_power);
  for (int r = 0; r < NUM_RAILS; r++) line = {line, $sformatf(" %0d", u_dut.est.rail_current[r])};
  line = {line, " recip"};
  for (int r = 0; r < NUM_RAILS; r++) line = {line, $sformatf(" %0d", u_dut.est.rail_recip[r])};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the window level of every core in the committed bank
function automatic void log_est_levels();
  string line;
  line = $sformatf("estlevel %0d", cycle);
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", u_dut.est.level[c])};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the sequencer's committed levels and ceilings, and its faults as hexadecimal masks
function automatic void log_seq_state();
  string line;
  line = $sformatf("seqstate %0d committed", cycle);
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", seq_committed_logged[c])};
  line = {line, " ceiling"};
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0d", seq_ceiling_logged[c])};
  line = {line, $sformatf(" fault %0h %0h", seq_core_fault_logged, seq_rail_fault_logged)};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the allocator flags in force, as hexadecimal masks, and the priced sums
function automatic void log_alloc_flags();
  string line;
  line = $sformatf("flags %0d pkg %0d %0d rail %0h %0h core %0h %0h priced %0h", cycle,
                   u_dut.budget.pkg_saturated, u_dut.budget.pkg_floored,
                   u_dut.budget.rail_saturated, u_dut.budget.rail_floored,
                   u_dut.budget.thermal_saturated, u_dut.budget.thermal_floored,
                   u_dut.budget.pkg_priced);
  for (int r = 0; r < NUM_RAILS; r++) line = {line, $sformatf(" %0h", u_dut.budget.rail_priced[r])};
  for (int c = 0; c < core_count; c++) line = {line, $sformatf(" %0h", u_dut.budget.thermal_priced[c])};
  line = {line, $sformatf(" moves %0d %0h %0h", u_dut.budget.pkg_moves_used,
                          u_dut.budget.rail_moves_used, u_dut.budget.thermal_moves_used)};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the package grant, rail budgets and thermal budgets of a capping result
function automatic void log_capping_results();
  string line;
  line = $sformatf("capres %0d grant %0d rail", cycle, u_dut.budget.pkg_grant);
  for (int r = 0; r < NUM_RAILS; r++) line = {line, $sformatf(" %0d", u_dut.budget.rail_budget[r])};
  line = {line, " core"};
  for (int c = 0; c < core_count; c++) begin
    line = {line, $sformatf(" %0d", u_dut.budget.thermal_budget[c])};
  end
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the predictor terms that the last start latched, and the hybrid trim in force
function automatic void log_used_deltas();
  string line;
  line = $sformatf("used %0d pkg %0d rail", cycle, u_dut.budget.pkg_used_delta);
  for (int r = 0; r < NUM_RAILS; r++) begin
    line = {line, $sformatf(" %0d", u_dut.budget.rail_used_delta[r])};
  end
  line = {line, $sformatf(" trim %0d", u_dut.budget.pkg_trim)};
  $fdisplay(log_fd, "%s", line);
endfunction

// Write the smallest margin of every rail over the period that ends
function automatic void log_margin_lows();
  string line;
  line = $sformatf("margins %0d", cycle);
  for (int r = 0; r < NUM_RAILS; r++) line = {line, $sformatf(" %0d", rail_margin_low[r])};
  $fdisplay(log_fd, "%s", line);
endfunction

// Lowest filtered temperature over the cores, as the block sees it
function automatic int unsigned coolest_temp();
  int unsigned lowest;
  lowest = 32'hFFFF_FFFF;
  for (int c = 0; c < core_count; c++) begin
    if ((filter_state[c] >> TEMP_FILT_FRAC) < lowest) lowest = filter_state[c] >> TEMP_FILT_FRAC;
  end
  return lowest;
endfunction

// Count the cores whose allocated target names a given limit
task automatic count_reasons(limit_e reason, output int unsigned count);
  logic [31:0] words[];
  read_levels(words);
  count = 0;
  for (int c = 0; c < core_count; c++) if (words[c][18:16] == reason) count++;
endtask

// Resume observation at the first period whose capping result is still ahead
function automatic void resync_periods();
  next_period = (cycle - period_start) / PERIOD_CYCLES + 1;
endfunction

// Observe periods and require most of them
task automatic observe_span(int unsigned periods, string what);
  int unsigned observed;
  observe_periods(periods, observed);
  $display("tb: cycle %0d %s, %0d of %0d periods observed", cycle, what, observed, periods);
  if (observed + 2 < periods) begin
    report_error($sformatf("%s: only %0d of %0d periods observed", what, observed, periods));
  end
endtask

// Bring the loop up with equal or unequal load and measure the uncapped power
task automatic control_bring_up(bit unequal);
  log_filter = 1'b1;
  if (unequal) set_unequal_load();
  else set_equal_load(200);
  bring_up_observed(6.0 * NUM_CORES);
  follow_step(8);
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);
endtask

// A thermal control limit below every core's temperature
task automatic test_therm_limit();
  int unsigned limit;
  int unsigned count;
  real core_watts;
  control_bring_up(1'b0);

  // Use a proportional gain alone with the top at the core power. The cores
  // heat over hundreds of periods, so an integral term would drive them to
  // their floors before the temperatures follow.
  core_watts = full_watts / NUM_CORES;
  u_apb.write(REG_CAP_CORE_MAX, watts_code(core_watts));
  u_apb.write(REG_CAP_THERM_GAIN, {16'h0000, 16'h0040});
  limit = coolest_temp() - 4;
  u_apb.write(REG_CAP_THERM_LIMIT, limit);
  $display("tb: cycle %0d thermal limit code %0d, 1 C below the coolest core", cycle, limit);
  resync_periods();
  observe_span(30, "thermal limit");
  count_reasons(LIMIT_THERMAL, count);
  $display("tb: %0d cores limited by their thermal budget, coolest core at code %0d", count,
           coolest_temp());
  if (count == 0) report_error("thermal limit: no core is limited by its thermal budget");
endtask

// A current limit below what every rail draws
task automatic test_rail_limit();
  logic [31:0] current;
  logic [31:0] power;
  logic [31:0] top;
  int unsigned count;
  control_bring_up(1'b1);

  // Limit rail r to 60 % to 75 % of its present current, with the rail
  // budgets' top at the largest rail power so that the integrators start near it
  top = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    u_apb.read(rail_reg(r, RAIL_CURRENT), current);
    u_apb.read(rail_reg(r, RAIL_POWER), power);
    if (power[26:0] > top) top = power[26:0];
    u_apb.write(REG_CAP_RAIL_LIMIT + 16'(4 * r), current[26:0] * (12 + r % 4) / 20);
  end
  u_apb.write(REG_CAP_RAIL_MAX, top);
  u_apb.write(REG_CAP_RAIL_GAIN, {16'h0020, 16'h0080});
  $display("tb: cycle %0d every rail limited to 60 %% to 75 %% of its current", cycle);
  resync_periods();
  observe_span(30, "rail limits");
  count_reasons(LIMIT_RAIL, count);
  $display("tb: %0d cores limited by their rail budget", count);
  if (count == 0) report_error("rail limit: no core is limited by its rail budget");
endtask

// A regulator that stops answering, then is mended and cleared
task automatic test_fault_vreg();
  logic [31:0] data;
  control_bring_up(1'b0);

  // Stop rail 0's regulator and force a voltage decrease
  u_vreg.mode[0] = DEV_NEVER_ACK;
  set_pkg_cap(0.4 * full_watts);
  $display("tb: cycle %0d rail 0 regulator stops answering", cycle);
  observe_span(12, "regulator fault, cap lowered");
  u_apb.read(REG_VREG_FAULT, data);
  if (!data[0]) report_error("VREG_FAULT.TIMEOUT[0] not set after the regulator stopped");
  set_pkg_cap(6.0 * NUM_CORES);
  resync_periods();
  observe_span(8, "regulator fault, cap raised");

  // Mend the regulator and clear the fault
  u_vreg.mode[0] = DEV_NORMAL;
  u_apb.write(REG_VREG_FAULT, 32'h1);
  $display("tb: cycle %0d rail 0 fault cleared", cycle);
  resync_periods();
  observe_span(12, "regulator fault cleared");
  u_apb.read(REG_VREG_FAULT, data);
  if (data[0]) report_error("VREG_FAULT.TIMEOUT[0] still set after the clear");
endtask

// A clock generator that acknowledges after its timeout, then is mended and cleared
task automatic test_fault_clk();
  logic [31:0] data;
  control_bring_up(1'b0);
  set_pkg_cap(0.3 * full_watts);
  observe_span(10, "cap lowered");

  // Make core 0 answer late and ask it to rise
  u_clkgen.mode[0] = DEV_LATE_ACK;
  set_pkg_cap(6.0 * NUM_CORES);
  $display("tb: cycle %0d core 0 clock generator answers late", cycle);
  resync_periods();
  observe_span(12, "late clock acknowledge");
  u_apb.read(REG_CLK_TIMEOUT, data);
  if (!data[0]) report_error("CLK_TIMEOUT[0] not set after the late acknowledge");

  // Mend the clock generator and clear the faults
  u_clkgen.mode[0] = DEV_NORMAL;
  u_apb.write(REG_CLK_TIMEOUT, 32'h1);
  u_apb.write(REG_CLK_STRAY, 32'h1);
  $display("tb: cycle %0d core 0 faults cleared", cycle);
  resync_periods();
  observe_span(12, "clock faults cleared");
  u_apb.read(core_reg(0, CORE_LEVEL), data);
  if (data[28]) report_error("CORE_LEVEL[0].FAULT still set after the clear");
endtask

// A thermal trip of one core, held for several periods, then left
task automatic test_trip_control();
  logic [31:0] data;
  int unsigned limit;
  control_bring_up(1'b0);
  set_pkg_cap(0.6 * full_watts);
  observe_span(6, "cap lowered");

  // Trip core 1 to level 2 with a limit 10 C above it and a sensor that reads 40 C high
  limit = (filter_state[1] >> TEMP_FILT_FRAC) + 40;
  u_apb.write(REG_THERM_TRIP, 32'(2 << 16) | limit);
  u_plant.sensor_offset_c[1] = 40.0;
  $display("tb: cycle %0d core 1 heated past the trip limit code %0d", cycle, limit);
  resync_periods();
  observe_span(12, "core 1 tripped");
  u_apb.read(REG_TRIP, data);
  if (!data[1]) report_error("TRIP bit of core 1 not set");
  if (u_clkgen.level[1] > 2) begin
    report_error($sformatf("core 1 at level %0d while tripped", u_clkgen.level[1]));
  end

  // Cool down and leave the trip
  u_plant.sensor_offset_c[1] = 0.0;
  $display("tb: cycle %0d core 1 cooled", cycle);
  resync_periods();
  observe_span(12, "trip left");
  u_apb.read(core_reg(1, CORE_TEMP), data);
  if (data[16]) report_error("core 1 still tripped after cooling");
endtask

`include "msk_tb_therm_cases.svh"
`include "msk_tb_windup_cases.svh"

// Run a test of this file by name
task automatic run_control_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "therm_limit": test_therm_limit();
    "rail_limit": test_rail_limit();
    "fault_vreg": test_fault_vreg();
    "fault_clk": test_fault_clk();
    "trip_control": test_trip_control();
    "hot_critical": test_hot_critical();
    default: run_windup_test(name, known);
  endcase
endtask
