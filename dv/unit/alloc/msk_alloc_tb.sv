// Budget allocator unit testbench

module msk_alloc_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter string BUILD = "large"
) ();

  localparam int unsigned LATENCY_LIMIT = 200;
  localparam int unsigned WATCHDOG_MARGIN = 2000;
  localparam int unsigned RESET_CYCLES = 100;
  localparam int unsigned NUM_POLICIES = 6;
  localparam int unsigned MAX_REPORTS = 40;

  // Event kinds of the stimulus file
  localparam int EVENT_LOAD = 0;
  localparam int EVENT_COMMIT = 1;
  localparam int EVENT_GRANT = 2;
  localparam int EVENT_POLICY = 3;
  localparam int EVENT_CLASS = 4;
  localparam int EVENT_BUDGET = 5;
  localparam int EVENT_POWER = 6;
  localparam int EVENT_CONFIG = 7;
  localparam int EVENT_LEVELS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  msk_cfg_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) cfg ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp ();
  msk_budget_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) budget ();
  msk_opstate_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) opstate ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) thermal_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) droop_cap ();
  msk_cap_if #(.NUM_CORES(NUM_CORES)) idle_cap ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();
  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  msk_budget_allocator #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .temp(temp),
      .budget(budget),
      .opstate(opstate),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .idle(idle),
      .target(target),
      .status(status)
  );

  // Cycle count and watchdog
  int unsigned cycle = 0;
  int unsigned watchdog = 1000000;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int stim_fd;
  int target_fd;
  int pred_fd;

  // Keep the readers out of line, they are called from every loop
  function automatic longint read_value(int fd);
    /*verilator no_inline_task*/
    longint value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("TEST FAILED: short read from a case file");
      $finish;
    end
    return value;
  endfunction

  function automatic string read_word(int fd);
    /*verilator no_inline_task*/
    string word;
    if ($fscanf(fd, "%s", word) != 1) begin
      $display("TEST FAILED: short read from a case file");
      $finish;
    end
    return word;
  endfunction

  task automatic check(string what, int index, longint seen, longint expected);
    if (seen != expected) begin
      errors++;
      if (errors < MAX_REPORTS) begin
        $display("  mismatch %s[%0d]: expected %0d, seen %0d", what, index, expected, seen);
      end
    end
  endtask

  // Budget values of the next capping result
  budget_t grant_value;
  budget_t [NUM_RAILS-1:0] rail_value;
  power_t [NUM_CORES-1:0] thermal_value;

  task automatic read_budget();
    grant_value = budget_t'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) rail_value[r] = budget_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) thermal_value[c] = power_t'(read_value(stim_fd));
  endtask

  task automatic read_classes();
    for (int c = 0; c < NUM_CORES; c++) cfg.pol_class[c] = class_t'(read_value(stim_fd));
  endtask

  task automatic read_power();
    for (int c = 0; c < NUM_CORES; c++) est.power[c] = power_t'(read_value(stim_fd));
  endtask

  // Write the fields that the commit work takes
  task automatic read_config();
    cfg.wake_activity = activity_t'(read_value(stim_fd));
    cfg.min_activity  = activity_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.level_freq[l] = freq_t'(read_value(stim_fd));
    for (int i = 0; i < LEAK_ENTRIES; i++) cfg.leak_grid[i] = leak_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.op_vmin[l] = vcode_t'(read_value(stim_fd));
  endtask

  // Change the committed levels, ceilings and faults
  task automatic read_levels();
    for (int c = 0; c < NUM_CORES; c++) opstate.committed[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.ceiling[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.core_fault[c] = 1'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) opstate.rail_fault[r] = 1'(read_value(stim_fd));
  endtask

  // Drive every input of one case, in the field order of the case writer
  task automatic load_inputs();
    cfg.wake_activity = activity_t'(read_value(stim_fd));
    cfg.min_activity  = activity_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.level_freq[l] = freq_t'(read_value(stim_fd));
    for (int i = 0; i < LEAK_ENTRIES; i++) cfg.leak_grid[i] = leak_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.op_vmin[l] = vcode_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) cfg.sw_floor[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) cfg.sw_ceiling[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.activity[c] = activity_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.level[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.gated[c] = 1'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.act_unit[c] = activity_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.favg[c] = freq_t'(read_value(stim_fd));
    read_power();
    for (int r = 0; r < NUM_RAILS; r++) est.rail_recip[r] = recip_t'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) est.rail_scale[r] = scale_t'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) est.rail_vavg[r] = vrail_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) thermal_cap.cap[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) droop_cap.cap[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) idle_cap.cap[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.committed[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.ceiling[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.core_fault[c] = 1'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) opstate.rail_fault[r] = 1'(read_value(stim_fd));
    cfg.policy = policy_e'(read_value(stim_fd));
    cfg.pol_count = POL_COUNT_W'(read_value(stim_fd));
    read_classes();
    read_budget();
  endtask

  // Step to the driving edge of a cycle, ending the pulses of the cycle before
  task automatic advance_to(int unsigned when);
    while (cycle < when) begin
      @(negedge clk);
      est.window_done = 1'b0;
      if (budget.valid) begin
        // Scramble the budgets once sampled, the allocator must have latched them
        budget.pkg_grant = '1;
        budget.rail_budget = '1;
        budget.thermal_budget = '1;
      end
      budget.valid = 1'b0;
    end
  endtask

  // Monitor: every target and predictor update against the model
  int unsigned base = 0;
  logic running = 1'b0;
  int unsigned grant_cycle = 0;
  int unsigned grant_before = 0;
  int targets_seen = 0;
  int preds_seen = 0;
  int targets_expected = 0;
  int preds_expected = 0;
  int max_latency[NUM_POLICIES];
  int allocations[NUM_POLICIES];

  task automatic check_target();
    int previous;
    int index;
    string name;
    int policy;
    int latency;
    int expected_latency;
    previous = errors;

    // Measure from the newest result that came before the publish cycle,
    // a result in that cycle belongs to the next allocation
    if (grant_cycle + 1 == cycle) latency = int'(cycle - grant_before);
    else latency = int'(cycle - grant_cycle);
    if (targets_seen >= targets_expected) begin
      errors++;
      $display("  target.valid in cycle %0d beyond the %0d expected", cycle - base,
               targets_expected);
      return;
    end
    index = int'(read_value(target_fd));
    name = read_word(target_fd);
    policy = int'(read_value(target_fd));
    expected_latency = int'(read_value(target_fd));
    check("latency", index, latency, expected_latency);
    for (int c = 0; c < NUM_CORES; c++) check("level", c, target.level[c], read_value(target_fd));
    for (int c = 0; c < NUM_CORES; c++) check("budget", c, target.budget[c], read_value(target_fd));
    for (int c = 0; c < NUM_CORES; c++) check("reason", c, target.reason[c], read_value(target_fd));
    check("pkg_floored", 0, budget.pkg_floored, read_value(target_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_floored", r, budget.rail_floored[r], read_value(target_fd));
    for (int c = 0; c < NUM_CORES; c++)
      check("thermal_floored", c, budget.thermal_floored[c], read_value(target_fd));
    check("pkg_saturated", 0, budget.pkg_saturated, read_value(target_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_saturated", r, budget.rail_saturated[r], read_value(target_fd));
    for (int c = 0; c < NUM_CORES; c++)
      check("thermal_saturated", c, budget.thermal_saturated[c], read_value(target_fd));
    check("pkg_moves_used", 0, budget.pkg_moves_used, read_value(target_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_moves_used", r, budget.rail_moves_used[r], read_value(target_fd));
    for (int c = 0; c < NUM_CORES; c++)
      check("thermal_moves_used", c, budget.thermal_moves_used[c], read_value(target_fd));
    check("targets_valid", index, status.targets_valid, 1);
    if (latency > int'(LATENCY_LIMIT)) begin
      errors++;
      $display("  latency %0d cycles is over %0d", latency, LATENCY_LIMIT);
    end
    if (policy >= 0 && policy < int'(NUM_POLICIES)) begin
      allocations[policy]++;
      if (latency > max_latency[policy]) max_latency[policy] = latency;
    end
    targets_seen++;
    $display("allocation %0d (%s, policy %0d) in cycle %0d: latency %0d cycles, %0d mismatches",
             index, name, policy, cycle - base, latency, errors - previous);
  endtask

  task automatic check_pred();
    int previous;
    int index;
    int expected_cycle;
    previous = errors;
    if (preds_seen >= preds_expected) begin
      errors++;
      $display("  pred_valid in cycle %0d beyond the %0d expected", cycle - base, preds_expected);
      return;
    end
    index = int'(read_value(pred_fd));
    expected_cycle = int'(read_value(pred_fd));
    check("pred_valid cycle", index, cycle - base, expected_cycle);
    check("pkg_pred_delta", index, longint'(budget.pkg_pred_delta), read_value(pred_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_pred_delta", r, longint'(budget.rail_pred_delta[r]), read_value(pred_fd));
    preds_seen++;
    $display("predictor update %0d in cycle %0d: %0d mismatches", index, cycle - base,
             errors - previous);
  endtask

  always @(posedge clk) begin
    if (running) begin
      if (budget.valid) begin
        grant_cycle  <= cycle;
        grant_before <= grant_cycle;
      end
      if (target.valid) check_target();
      if (budget.pred_valid) check_pred();
    end
  end

  // Outputs after reset, before any capping result
  task automatic check_reset_outputs();
    int previous;
    previous = errors;
    $display("allocator %s build: outputs after reset", BUILD);
    for (int wait_cycle = 0; wait_cycle < int'(RESET_CYCLES); wait_cycle++) begin
      @(negedge clk);
      if (target.valid !== 1'b0) check("target.valid", wait_cycle, target.valid, 0);
      if (budget.pred_valid !== 1'b0) check("pred_valid", wait_cycle, budget.pred_valid, 0);
      for (int c = 0; c < NUM_CORES; c++) begin
        check("reset level", c, target.level[c], 0);
        check("reset budget", c, target.budget[c], 0);
        check("reset reason", c, target.reason[c], LIMIT_NONE);
      end
      check("reset pkg_floored", 0, budget.pkg_floored, 0);
      check("reset rail_floored", 0, longint'(budget.rail_floored), 0);
    end
    $display("allocator %s build: %0d mismatches in %0d cycles after reset", BUILD,
             errors - previous, RESET_CYCLES);
  endtask

  function automatic int open_case(string dir, string test_name, string kind);
    int fd;
    string path;
    path = {dir, "/alloc_", BUILD, "_", test_name, "_", kind, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: %s not found", path);
      $finish;
    end
    return fd;
  endfunction

  initial begin
    string dir;
    string test_name;
    int events;
    int unsigned when;
    int kind;
    int unsigned finish;
    int commits;
    int grants;

    if (!$value$plusargs("build_dir=%s", dir)) dir = "build/test";
    if (!$value$plusargs("test=%s", test_name)) test_name = "cases";
    stim_fd = open_case(dir, test_name, "stim");
    target_fd = open_case(dir, test_name, "targets");
    pred_fd = open_case(dir, test_name, "preds");
    events = int'(read_value(stim_fd));
    finish = int'(read_value(stim_fd));
    targets_expected = int'(read_value(target_fd));
    preds_expected = int'(read_value(pred_fd));
    for (int p = 0; p < int'(NUM_POLICIES); p++) begin
      max_latency[p] = 0;
      allocations[p] = 0;
    end
    $display("allocator %s build, %s: %0d events, %0d allocations and %0d predictor updates",
             BUILD, test_name, events, targets_expected, preds_expected);

    // Quiet interfaces
    est.window_done = 1'b0;
    est.window_close = 1'b0;
    budget.valid = 1'b0;
    budget.pkg_grant = '0;
    budget.rail_budget = '0;
    budget.thermal_budget = '0;
    cfg.loop_en = 1'b1;
    cfg.policy = POLICY_EQUAL;
    cfg.pol_count = '0;
    cfg.pol_class = '0;
    cfg.pol_gain = '0;
    cfg.pol_guard = '0;
    idle.powered = '1;
    idle.waking = '0;
    idle.state = '0;
    temp.trip = '0;
    temp.ext_hot = 1'b0;
    temp.critical = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (test_name == "reset") check_reset_outputs();
    repeat (2) @(negedge clk);

    // Events at their cycles, counted from the first one
    base = cycle;
    watchdog = base + finish + WATCHDOG_MARGIN;
    running = 1'b1;
    commits = 0;
    grants = 0;
    for (int e = 0; e < events; e++) begin
      when = int'(read_value(stim_fd));
      kind = int'(read_value(stim_fd));
      advance_to(base + when);
      case (kind)
        EVENT_LOAD:   load_inputs();
        EVENT_COMMIT: begin
          est.window_done = 1'b1;
          commits++;
        end
        EVENT_GRANT: begin
          budget.pkg_grant = grant_value;
          budget.rail_budget = rail_value;
          budget.thermal_budget = thermal_value;
          budget.valid = 1'b1;
          grants++;
        end
        EVENT_POLICY: begin
          cfg.policy = policy_e'(read_value(stim_fd));
          cfg.pol_count = POL_COUNT_W'(read_value(stim_fd));
        end
        EVENT_CLASS:  read_classes();
        EVENT_BUDGET: read_budget();
        EVENT_POWER:  read_power();
        EVENT_CONFIG: read_config();
        EVENT_LEVELS: read_levels();
        default: begin
          $display("TEST FAILED: unknown event kind %0d", kind);
          $finish;
        end
      endcase
    end
    advance_to(base + finish);
    @(posedge clk);
    #0.5;

    $display("allocator %s build: %0d commits and %0d capping results driven", BUILD, commits,
             grants);
    if (targets_seen != targets_expected) begin
      errors++;
      $display("  %0d allocations seen, %0d expected", targets_seen, targets_expected);
    end
    if (preds_seen != preds_expected) begin
      errors++;
      $display("  %0d predictor updates seen, %0d expected", preds_seen, preds_expected);
    end
    for (int p = 0; p < int'(NUM_POLICIES); p++) begin
      if (allocations[p] > 0) begin
        $display("allocator %s build: policy %0d, %0d allocations, longest latency %0d cycles",
                 BUILD, p, allocations[p], max_latency[p]);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule

module msk_alloc_tb_large;
  msk_alloc_tb #(
      .NUM_CORES(64),
      .NUM_RAILS(8),
      .BUILD("large")
  ) u_tb ();
endmodule

module msk_alloc_tb_small;
  msk_alloc_tb #(
      .NUM_CORES(16),
      .NUM_RAILS(2),
      .BUILD("small")
  ) u_tb ();
endmodule
