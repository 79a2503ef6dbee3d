// Budget allocator unit testbench

module msk_alloc_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter string BUILD = "large"
) ();

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned LATENCY_LIMIT = 200;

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
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int stim_fd;
  int exp_fd;

  // Keep the reader out of line, it is called from every unrolled loop
  function automatic longint read_value(int fd);
    /*verilator no_inline_task*/
    longint value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("TEST FAILED: short read from a case file");
      $finish;
    end
    return value;
  endfunction

  task automatic check(string what, int index, longint seen, longint expected);
    if (seen != expected) begin
      errors++;
      if (errors < 40) begin
        $display("  mismatch %s[%0d]: expected %0d, seen %0d", what, index, expected, seen);
      end
    end
  endtask

  // Drive one case onto the interfaces
  int mode;
  int grant_delay;
  int check_pred;
  budget_t grant_value;
  budget_t [NUM_RAILS-1:0] rail_value;
  power_t [NUM_CORES-1:0] thermal_value;

  task automatic load_case();
    mode = int'(read_value(stim_fd));
    grant_delay = int'(read_value(stim_fd));
    check_pred = int'(read_value(stim_fd));
    cfg.wake_activity = activity_t'(read_value(stim_fd));
    cfg.min_activity = activity_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.level_freq[l] = freq_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.level_freq_inv[l] = freq_t'(read_value(stim_fd));
    for (int i = 0; i < LEAK_ENTRIES; i++) cfg.leak_grid[i] = leak_t'(read_value(stim_fd));
    for (int l = 0; l < NUM_LEVELS; l++) cfg.op_vmin[l] = vcode_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) cfg.sw_floor[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) cfg.sw_ceiling[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.activity[c] = activity_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.level[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) est.gated[c] = 1'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) est.rail_recip[r] = recip_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) thermal_cap.cap[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) droop_cap.cap[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) idle_cap.cap[c] = level_t'(read_value(stim_fd));
    grant_value = budget_t'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) rail_value[r] = budget_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) thermal_value[c] = power_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.committed[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.ceiling[c] = level_t'(read_value(stim_fd));
    for (int c = 0; c < NUM_CORES; c++) opstate.core_fault[c] = 1'(read_value(stim_fd));
    for (int r = 0; r < NUM_RAILS; r++) opstate.rail_fault[r] = 1'(read_value(stim_fd));
  endtask

  // Assign whole vectors. Verilator keeps only the last nonblocking write to an element of a
  // packed array made in a loop that it does not unroll, in an initial block or its tasks.
  task automatic pulse_grant();
    budget.pkg_grant <= grant_value;
    budget.rail_budget <= rail_value;
    budget.thermal_budget <= thermal_value;
    budget.valid <= 1'b1;
    @(posedge clk);
    budget.valid <= 1'b0;
    budget.pkg_grant <= '1;
  endtask

  // Compare one allocation with the model
  task automatic check_case(int index, int latency, logic signed [PKG_POWER_W:0] pkg_pred,
                            logic signed [RAIL_CURRENT_W:0] rail_pred[NUM_RAILS]);
    int previous;
    previous = errors;
    void'(read_value(exp_fd));
    for (int c = 0; c < NUM_CORES; c++) check("level", c, target.level[c], read_value(exp_fd));
    for (int c = 0; c < NUM_CORES; c++) check("budget", c, target.budget[c], read_value(exp_fd));
    for (int c = 0; c < NUM_CORES; c++) check("reason", c, target.reason[c], read_value(exp_fd));
    check("pkg_floored", 0, budget.pkg_floored, read_value(exp_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_floored", r, budget.rail_floored[r], read_value(exp_fd));
    for (int c = 0; c < NUM_CORES; c++)
      check("thermal_floored", c, budget.thermal_floored[c], read_value(exp_fd));
    check("pkg_saturated", 0, budget.pkg_saturated, read_value(exp_fd));
    for (int r = 0; r < NUM_RAILS; r++)
      check("rail_saturated", r, budget.rail_saturated[r], read_value(exp_fd));
    for (int c = 0; c < NUM_CORES; c++)
      check("thermal_saturated", c, budget.thermal_saturated[c], read_value(exp_fd));
    if (check_pred != 0) begin
      check("pkg_pred_delta", 0, longint'(pkg_pred), read_value(exp_fd));
      for (int r = 0; r < NUM_RAILS; r++)
      check("rail_pred_delta", r, longint'(rail_pred[r]), read_value(exp_fd));
    end else begin
      for (int r = 0; r <= NUM_RAILS; r++) void'(read_value(exp_fd));
    end
    if (latency > int'(LATENCY_LIMIT)) begin
      errors++;
      $display("  latency %0d cycles is over %0d", latency, LATENCY_LIMIT);
    end
    $display("case %0d: latency %0d cycles, %0d mismatches", index, latency, errors - previous);
  endtask

  int max_latency = 0;

  // Outputs after reset, before any capping result
  task automatic check_reset_outputs();
    int previous;
    previous = errors;
    $display("allocator %s build: outputs after reset", BUILD);
    for (int wait_cycle = 0; wait_cycle < 100; wait_cycle++) begin
      @(posedge clk);
      #0.5;
      if (target.valid !== 1'b0) check("target.valid", wait_cycle, target.valid, 0);
      for (int c = 0; c < NUM_CORES; c++) begin
        check("reset level", c, target.level[c], 0);
        check("reset budget", c, target.budget[c], 0);
        check("reset reason", c, target.reason[c], LIMIT_NONE);
      end
      check("reset pkg_floored", 0, budget.pkg_floored, 0);
      check("reset rail_floored", 0, longint'(budget.rail_floored), 0);
    end
    $display("allocator %s build: %0d mismatches in 100 cycles after reset", BUILD,
             errors - previous);
  endtask

  initial begin
    string dir;
    string test_name;
    int cases;
    logic signed [PKG_POWER_W:0] pkg_pred;
    logic signed [RAIL_CURRENT_W:0] rail_pred[NUM_RAILS];

    if (!$value$plusargs("build_dir=%s", dir)) dir = "build/test";
    if (!$value$plusargs("test=%s", test_name)) test_name = "cases";

    // Check the reset state alone, no case files needed
    if (test_name == "reset") begin
      est.window_done = 1'b0;
      est.window_close = 1'b0;
      budget.valid = 1'b0;
      cfg.loop_en = 1'b1;
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      check_reset_outputs();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d mismatches", errors);
      $finish;
    end

    stim_fd = $fopen({dir, "/alloc_", BUILD, "_stim.txt"}, "r");
    exp_fd  = $fopen({dir, "/alloc_", BUILD, "_exp.txt"}, "r");
    if (stim_fd == 0 || exp_fd == 0) begin
      $display("TEST FAILED: case files for the %s build not found in %s", BUILD, dir);
      $finish;
    end
    cases = int'(read_value(stim_fd));
    $display("allocator %s build: %0d cases", BUILD, cases);

    // Quiet interfaces
    est.window_done = 1'b0;
    est.window_close = 1'b0;
    budget.valid = 1'b0;
    budget.pkg_grant = '0;
    cfg.loop_en = 1'b1;
    cfg.policy = POLICY_EQUAL;
    idle.powered = '1;
    idle.waking = '0;
    idle.state = '0;
    temp.trip = '0;
    temp.ext_hot = 1'b0;
    temp.critical = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int index = 0; index < cases; index++) begin
      int start;
      int latency;
      void'(read_value(stim_fd));
      load_case();
      @(posedge clk);

      // Commit a bank, then the capping result
      est.window_done <= 1'b1;
      @(posedge clk);
      est.window_done <= 1'b0;
      if (mode == 0) begin
        while (!budget.pred_valid) @(posedge clk);
        pkg_pred  = budget.pkg_pred_delta;
        rail_pred = budget.rail_pred_delta;
        repeat (3) @(posedge clk);
      end else begin
        repeat (grant_delay) @(posedge clk);
      end
      start = int'(cycle);
      pulse_grant();
      while (!target.valid) @(posedge clk);
      latency = int'(cycle) - start;
      if (latency > max_latency) max_latency = latency;
      #0.5;
      check_case(index, latency, pkg_pred, rail_pred);
      repeat (60) @(posedge clk);
    end

    $display("allocator %s build: longest latency %0d cycles", BUILD, max_latency);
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
