// Anti-windup at the top

// Recommended package gains, kp 0.125 and ki 0.25
localparam logic [31:0] WINDUP_PKG_GAIN = 32'h0040_0020;

// Reset values of the budget tops
localparam logic [29:0] WINDUP_RAIL_MAX = 30'h3FFF_FFFF;
localparam logic [23:0] WINDUP_CORE_MAX = 24'hFF_FFFF;

// Core whose software ceiling is raised, and the periods before the raise
localparam int unsigned WINDUP_RAISED_CORE = 5;
localparam int unsigned WINDUP_LOW_CEILING = 2;
localparam int unsigned WINDUP_RAISE_PERIOD = 6;

// Periods observed after the real tables are in force, and after a cap
localparam int unsigned WINDUP_TABLE_PERIODS = 12;
localparam int unsigned WINDUP_CAP_PERIODS = 20;

// Level words read per period, all cores in two periods of the large build
localparam int unsigned WINDUP_READS = (NUM_CORES > 32) ? 32 : NUM_CORES;

bit windup_watch = 1'b0;
int unsigned windup_results = 0;
int unsigned windup_result_errors = 0;
int unsigned windup_reported = 0;
int unsigned windup_hidden = 0;
logic [31:0] windup_level[NUM_CORES];
longint signed windup_level_period[NUM_CORES];

// Report the first few faults and count the rest, so that the test runs to its summary
function automatic void windup_fault(string text);
  if (windup_reported < 8) begin
    windup_reported++;
    report_error(text);
  end else begin
    windup_hidden++;
  end
endfunction

// Compare every rail and thermal budget with its max at each capping result
always @(posedge clk) begin
  int unsigned wrong;
  string first;
  if (windup_watch && rst_n && u_dut.budget.valid) begin
    wrong = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (u_dut.budget.rail_budget[r] != WINDUP_RAIL_MAX) begin
        if (wrong == 0) first = $sformatf("rail %0d budget 0x%0h", r, u_dut.budget.rail_budget[r]);
        wrong++;
      end
    end
    for (int c = 0; c < core_count; c++) begin
      if (u_dut.budget.thermal_budget[c] != WINDUP_CORE_MAX) begin
        if (wrong == 0) begin
          first = $sformatf("core %0d thermal budget 0x%0h", c, u_dut.budget.thermal_budget[c]);
        end
        wrong++;
      end
    end
    if (wrong != 0) begin
      windup_result_errors++;
      windup_fault($sformatf("cycle %0d: %0d budgets below their max with zero gains, first %s",
                             cycle, wrong, first));
    end
    windup_results++;
  end
end

// Print the tallies and fail on the faults not printed
function automatic void windup_summary();
  $display("tb: %0d capping results compared, %0d with a budget below its max", windup_results,
           windup_result_errors);
  if (windup_hidden != 0) report_error($sformatf("%0d more faults not printed", windup_hidden));
endfunction

// Program everything but the capping loop, then the package gains alone
task automatic windup_program();
  apply_reset();
  program_op_table();
  u_apb.write(REG_SEQ_SLEW, slew_step);
  u_apb.write(REG_SEQ_SETTLE, SEQ_SETTLE);
  if (logging) $fdisplay(log_fd, "seqcfg slew %0d settle %0d", slew_step, SEQ_SETTLE);
  u_apb.write(REG_SEQ_VREG_TIMEOUT, SEQ_VREG_TIMEOUT);
  u_apb.write(REG_SEQ_CLK_TIMEOUT, SEQ_CLK_TIMEOUT);
  u_apb.write(REG_THERM_FILTER, 2);
  cfg_filt_shift = 2;
  u_apb.write(REG_ALLOC_WAKE_ACTIVITY, 32'h0000_2000);
  u_apb.write(REG_ALLOC_MIN_ACTIVITY, 32'h0000_0010);
  open_ramp_after_reset();
  u_apb.write(REG_CAP_PKG_GAIN, WINDUP_PKG_GAIN);
endtask

// Write the tables into the shadow bank and enable the loop before the close that swaps them
task automatic windup_enable_before_swap();
  logic [31:0] data;
  program_bank(BANK_CHAR);

  // Request the swap early in a window, so that the enable lands before its close
  wait_window_phase(8);
  request_swap();
  enable_loop();
  u_apb.read(REG_TABLE_CTRL, data);
  if (!data[8] || active_bank_tag == BANK_CHAR) begin
    report_error("swap applied before the loop was enabled");
  end
  $display("tb: cycle %0d loop enabled with the swap pending, TABLE_CTRL 0x%08h", cycle, data);
  windup_watch = 1'b1;
endtask

// Read the budgets of one period after its capping result, and level words after its allocation
task automatic windup_period(longint unsigned k);
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  int unsigned first;
  int unsigned wrong;

  // Read every rail budget and a share of the thermal budgets
  while (cycle < period_cycle(k) + CAP_RESULT_DELAY + 1) @(negedge clk);
  first = (NUM_CORES > WINDUP_READS && k % 2 == 1) ? WINDUP_READS : 0;
  addrs = new[1 + NUM_RAILS + WINDUP_READS];
  addrs[0] = REG_PKG_GRANT;
  for (int r = 0; r < NUM_RAILS; r++) addrs[1+r] = rail_reg(r, RAIL_BUDGET);
  for (int i = 0; i < int'(WINDUP_READS); i++) begin
    addrs[1+NUM_RAILS+i] = core_reg(first + i, CORE_THERM_BUDGET);
  end
  u_apb.read_burst(addrs, data, sampled);
  wrong = 0;
  for (int i = 1; i < int'(1 + NUM_RAILS + WINDUP_READS); i++) begin
    if ((i <= NUM_RAILS) ? (data[i][29:0] != WINDUP_RAIL_MAX) : (data[i][23:0] != WINDUP_CORE_MAX))
      wrong++;
  end
  if (wrong != 0) begin
    windup_fault($sformatf(
                 "period %0d: %0d of %0d budget reads below max, RAIL_BUDGET[0] 0x%08h, CORE_THERM_BUDGET[%0d] 0x%08h",
                 k, wrong, NUM_RAILS + WINDUP_READS, data[1], first, data[1+NUM_RAILS]));
  end
  seen_grant = data[0];

  // Read the level words of the same share once the allocation is out
  while (cycle < period_cycle(k) + CAP_RESULT_DELAY + ALLOC_LIMIT + 1) @(negedge clk);
  addrs = new[WINDUP_READS];
  for (int i = 0; i < int'(WINDUP_READS); i++) addrs[i] = core_reg(first + i, CORE_LEVEL);
  u_apb.read_burst(addrs, data, sampled);
  if (sampled[WINDUP_READS-1] > period_cycle(k + 1) + CAP_RESULT_DELAY) begin
    windup_fault($sformatf("period %0d: level reads ran past the next capping result", k));
    return;
  end
  for (int i = 0; i < int'(WINDUP_READS); i++) begin
    windup_level[first+i] = data[i];
    windup_level_period[first+i] = longint'(k);
  end
  $display("tb: period %0d plant %.2f W grant %.2f W", k, recent_watts(1),
           real'(seen_grant[29:0]) / 65536.0);
endtask

// Count the cores whose last target is above 0, and those whose ceiling allows it
function automatic void windup_count(longint unsigned since, output int unsigned above,
                                     output int unsigned allowed, output int unsigned stale);
  above = 0;
  allowed = 0;
  stale = 0;
  for (int c = 0; c < core_count; c++) begin
    if (windup_level_period[c] < longint'(since)) stale++;
    else if (windup_level[c][7:4] != 0) begin
      allowed++;
      if (windup_level[c][15:12] != 0) above++;
    end
  end
endfunction

// Reset gains, tables swapped in after the enable
task automatic test_windup_reset_tables();
  longint unsigned k;
  longint unsigned swap_period;
  int unsigned above;
  int unsigned allowed;
  int unsigned stale;
  longint signed first_all;
  set_equal_load(200);
  windup_program();
  windup_enable_before_swap();
  foreach (windup_level_period[c]) windup_level_period[c] = -1;

  // Run until the swap is applied, then the periods after it
  k = 0;
  while (active_bank_tag != BANK_CHAR && k < 4) begin
    windup_period(k);
    k++;
  end
  if (active_bank_tag != BANK_CHAR) report_error("the swap was never applied");
  swap_period = k;
  $display("tb: cycle %0d tables in force from period %0d", cycle, swap_period);
  first_all = -1;
  for (int p = 0; p < int'(WINDUP_TABLE_PERIODS); p++) begin
    windup_period(k);
    windup_count(swap_period, above, allowed, stale);
    if (stale == 0 && above == allowed && first_all < 0) first_all = longint'(k);
    k++;
  end

  // Every core that its ceiling allows must target a level above 0
  windup_count(k - 2, above, allowed, stale);
  $display("tb: %0d of %0d cores whose ceiling allows it target a level above 0, %0d unread",
           above, allowed, stale);
  if (stale != 0) report_error($sformatf("%0d cores not read in the last two periods", stale));
  if (above != allowed) begin
    report_error($sformatf("%0d periods after the tables: %0d of %0d cores target above 0",
                           WINDUP_TABLE_PERIODS, above, allowed));
  end
  if (first_all >= 0) $display("tb: every core above 0 from period %0d", first_all);
  windup_summary();
  if (windup_results < WINDUP_TABLE_PERIODS) report_error("too few capping results compared");
endtask

// Thermal gains 0 and one core's ceiling raised after six periods
task automatic test_windup_ceiling_raise();
  longint unsigned raise_cycle;
  longint unsigned k;
  set_equal_load(200);
  windup_program();
  load_bank(BANK_CHAR);
  set_core_limits(WINDUP_RAISED_CORE, 0, WINDUP_LOW_CEILING);
  foreach (windup_level_period[c]) windup_level_period[c] = -1;
  enable_loop();
  windup_watch = 1'b1;
  for (k = 0; k < WINDUP_RAISE_PERIOD; k++) windup_period(k);
  if (windup_level_period[WINDUP_RAISED_CORE] >= 0 &&
      windup_level[WINDUP_RAISED_CORE][15:12] > WINDUP_LOW_CEILING) begin
    report_error($sformatf("core %0d targets %0d above its ceiling %0d", WINDUP_RAISED_CORE,
                           windup_level[WINDUP_RAISED_CORE][15:12], WINDUP_LOW_CEILING));
  end

  // The allocation of the first capping result after the raise takes the new ceiling
  set_core_limits(WINDUP_RAISED_CORE, 0, 15);
  raise_cycle = cycle;
  $display("tb: cycle %0d core %0d ceiling raised to 15", cycle, WINDUP_RAISED_CORE);
  if (raise_cycle >= period_cycle(k) + CAP_RESULT_DELAY) begin
    report_error("the raise missed the capping result of the next period");
  end
  // Another core can sit one level below its ceiling for one allocation after a
  // temperature step, because its demand was priced at the previous latch (allocator
  // chapter, demand pass), so only the raised core is held to 15 in every period and
  // every core in the last one. check_control.py compares every allocation with the model.
  for (int p = 0; p < 4; p++) begin
    windup_period(k);
    for (int c = 0; c < core_count; c++) begin
      if (windup_level_period[c] >= longint'(WINDUP_RAISE_PERIOD) &&
          (c == WINDUP_RAISED_CORE || p == 3) && windup_level[c][15:12] != 15) begin
        windup_fault($sformatf("period %0d: core %0d targets %0d, expected 15", k, c,
                               windup_level[c][15:12]));
      end
    end
    k++;
  end
  windup_summary();
endtask

// A cap at 75 % of the uncapped power once the swapped tables are in force
task automatic test_windup_cap_after_swap();
  longint unsigned k;
  real cap;
  set_equal_load(200);
  windup_program();
  windup_enable_before_swap();
  foreach (windup_level_period[c]) windup_level_period[c] = -1;
  for (k = 0; k < 10; k++) windup_period(k);
  if (active_bank_tag != BANK_CHAR) report_error("the swap was never applied");
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);
  cap = 0.75 * full_watts;
  set_pkg_cap(cap);
  for (int p = 0; p < int'(WINDUP_CAP_PERIODS); p++) begin
    windup_period(k);
    k++;
  end
  windup_summary();
endtask

// Run a test of this file by name
task automatic run_windup_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "windup_reset_tables": test_windup_reset_tables();
    "windup_ceiling_raise": test_windup_ceiling_raise();
    "windup_cap_after_swap": test_windup_cap_after_swap();
    default: known = 1'b0;
  endcase
endtask
