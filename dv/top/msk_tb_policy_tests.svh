// Allocation policy tests

// Policy registers
localparam logic [15:0] REG_POL_COUNT = 16'h0B40;
localparam logic [15:0] REG_POL_HYBRID = 16'h0B44;
localparam logic [15:0] REG_POL_CLASS = 16'h0B80;
localparam logic [15:0] REG_CAP_PKG_TRIM = 16'h01D8;
localparam int unsigned CTRL_POLICY = 4;

// Priority classes, class = core % 4 in every word of eight cores
localparam logic [31:0] CLASS_PATTERN = 32'h3210_3210;

// Hybrid trim of the tests: gain in UQ8.8 W per rail code, guard in rail codes
localparam int unsigned HYBRID_GAIN = 16'h0001;
localparam int unsigned HYBRID_GUARD = 16'd400;

// The trim in force is checked from this many cycles after each period start.
// The trim of a period is known only once the margin of the cycle before the
// start is in, so the first cycles of a period are left to the loop's latch.
localparam int unsigned TRIM_SETTLE_CYCLES = 16;

// Configuration in force, rebuilt from the accepted writes
int unsigned shadow_policy;
longint unsigned shadow_pkg_limit;
int unsigned shadow_gain;
int unsigned shadow_guard;

// Hybrid trim model: lowest margin of the period in flight, and per period
// its start, its lowest margin and the trim it must use
int signed margin_low;
longint unsigned trim_start[$];
int signed trim_margin[$];
longint unsigned trim_value[$];
bit trim_watch;
bit trim_taken;
int trim_taken_worst;
int unsigned trim_checked_cycles;
int unsigned trim_errors;

// Reads of the trim register and those that found a trim
int unsigned hybrid_reads = 0;
int unsigned hybrid_trimmed = 0;

// Allocation latency of every period
bit alloc_watch;
bit alloc_pending;
longint unsigned alloc_start;
int alloc_worst;
int unsigned alloc_count;

initial begin
  shadow_policy = 0;
  shadow_pkg_limit = 32'h3FFF_FFFF;
  shadow_gain = 0;
  shadow_guard = 0;
  margin_low = 0;
  trim_watch = 1'b0;
  trim_taken = 1'b0;
  trim_taken_worst = -1;
  trim_checked_cycles = 0;
  trim_errors = 0;
  alloc_watch = 1'b0;
  alloc_pending = 1'b0;
  alloc_start = 0;
  alloc_worst = -1;
  alloc_count = 0;
end

// Merge the enabled byte lanes of a write into a register image
function automatic logic [31:0] merge_lanes(logic [31:0] image, logic [31:0] data,
                                            logic [3:0] strobes);
  for (int b = 0; b < 4; b++) if (strobes[b]) image[8*b+:8] = data[8*b+:8];
  return image;
endfunction

// Lowest margin over the rails in this cycle
function automatic int signed lowest_margin();
  int signed lowest;
  int signed value;
  lowest = int'(signed'(u_dut.railstate.margin[0]));
  for (int r = 1; r < NUM_RAILS; r++) begin
    value = int'(signed'(u_dut.railstate.margin[r]));
    if (value < lowest) lowest = value;
  end
  return lowest;
endfunction

// Trim of a period from its lowest margin and the configuration latched at its start
function automatic longint unsigned model_trim(int signed margin, longint unsigned limit,
                                               int unsigned gain, int unsigned guard);
  longint signed   shortfall;
  longint unsigned trim;
  shortfall = longint'(guard) - longint'(margin);
  if (shortfall < 0) shortfall = 0;
  trim = (longint'(gain) * shortfall) << 8;
  return (trim < limit) ? trim : limit;
endfunction

// Follow the trim of every period and the configuration it is latched from
always @(posedge clk) begin
  int signed lowest_now;
  longint unsigned k;
  longint unsigned trim;
  logic [31:0] image;
  lowest_now = lowest_margin();
  if (!rst_n) begin
    shadow_policy = 0;
    shadow_pkg_limit = 32'h3FFF_FFFF;
    shadow_gain = 0;
    shadow_guard = 0;
  end else begin
    // Latch the margin and the trim at every period start
    if (loop_running && cycle >= period_start && (cycle - period_start) % PERIOD_CYCLES == 0) begin
      k = (cycle - period_start) / PERIOD_CYCLES;
      trim = 0;
      if (shadow_policy == POLICY_HYBRID && k != 0) begin
        trim = model_trim(margin_low, shadow_pkg_limit, shadow_gain, shadow_guard);
      end
      trim_start.push_back(cycle);
      trim_margin.push_back(k == 0 ? lowest_now : margin_low);
      trim_value.push_back(trim);
      if (logging && shadow_policy == POLICY_HYBRID) begin
        $fdisplay(log_fd, "trim %0d period %0d margin %0d value %0d", cycle, k, margin_low, trim);
      end
      margin_low = lowest_now;
    end else if (lowest_now < margin_low) begin
      margin_low = lowest_now;
    end

    // Note how soon a new trim is in force
    if (trim_start.size() != 0 && cycle == trim_start[$]) trim_taken = 1'b0;
    if (trim_watch && loop_running && trim_start.size() > 1 && trim_start[$] >= period_start &&
        trim_value[$] != trim_value[$-1] && u_dut.budget.pkg_trim == trim_value[$] &&
        !trim_taken) begin
      trim_taken = 1'b1;
      if (int'(cycle - trim_start[$]) > trim_taken_worst) begin
        trim_taken_worst = int'(cycle - trim_start[$]);
      end
    end

    // Compare the trim in force after the latch
    if (trim_watch && loop_running && trim_start.size() != 0 && trim_start[$] >= period_start &&
        cycle >= trim_start[$] + TRIM_SETTLE_CYCLES) begin
      trim_checked_cycles++;
      if (u_dut.budget.pkg_trim != trim_value[$]) begin
        trim_errors++;
        if (trim_errors <= 5) begin
          report_error($sformatf(
                       "cycle %0d: budget.pkg_trim 0x%0h, expected 0x%0h (lowest margin %0d)",
                       cycle,
                       u_dut.budget.pkg_trim,
                       trim_value[$],
                       trim_margin[$]
                       ));
        end
      end
    end

    // Take the writes that complete at this edge
    if (psel && penable && pready && pwrite && !pslverr) begin
      case (paddr)
        REG_CTRL: if (pstrb[0]) shadow_policy = pwdata[CTRL_POLICY+:3];
        REG_CAP_PKG_LIMIT: begin
          image = merge_lanes(32'(shadow_pkg_limit), pwdata, pstrb);
          shadow_pkg_limit = image[29:0];
        end
        REG_POL_HYBRID: begin
          image = merge_lanes({16'(shadow_guard), 16'(shadow_gain)}, pwdata, pstrb);
          shadow_gain = image[15:0];
          shadow_guard = image[31:16];
        end
        default:  ;
      endcase
    end
  end
end

// Trim in force at a cycle, in watts
function automatic real trim_watts_at(longint unsigned when);
  for (int i = trim_start.size() - 1; i >= 0; i--) begin
    if (trim_start[i] <= when) return real'(trim_value[i]) / 65536.0;
  end
  return 0.0;
endfunction

// Model trim of the period that a read sampled in a cycle falls in, -1 if
// the read is too close to the start to tell
function automatic longint signed trim_expected_at(longint unsigned when);
  for (int i = trim_start.size() - 1; i >= 0; i--) begin
    if (trim_start[i] <= when) begin
      if (when < trim_start[i] + TRIM_SETTLE_CYCLES) return -1;
      return longint'(trim_value[i]);
    end
  end
  return -1;
endfunction

// Measure target.valid after every budget.valid
always @(posedge clk) begin
  int latency;
  if (!rst_n) begin
    alloc_pending = 1'b0;
  end else if (alloc_watch) begin
    if (u_dut.target.valid) begin
      if (!alloc_pending) begin
        report_error($sformatf("cycle %0d: target.valid without a budget.valid before it", cycle));
      end else begin
        latency = int'(cycle - alloc_start);
        alloc_count++;
        if (latency > alloc_worst) alloc_worst = latency;
        if (latency > int'(ALLOC_LIMIT)) begin
          report_error($sformatf(
                       "cycle %0d: target.valid %0d cycles after budget.valid", cycle, latency));
        end
      end
      alloc_pending = 1'b0;
    end
    if (alloc_pending && cycle > alloc_start + ALLOC_LIMIT) begin
      report_error($sformatf(
                   "no target.valid within %0d cycles of the budget.valid in cycle %0d",
                   ALLOC_LIMIT,
                   alloc_start
                   ));
      alloc_pending = 1'b0;
    end
    if (u_dut.budget.valid) begin
      if (alloc_pending) begin
        report_error($sformatf("cycle %0d: budget.valid while an allocation is pending", cycle));
      end
      alloc_pending = 1'b1;
      alloc_start   = cycle;
    end
  end
end

// Start measuring the allocation latency
function automatic void watch_allocations();
  alloc_watch   = 1'b1;
  alloc_pending = 1'b0;
  alloc_worst   = -1;
  alloc_count   = 0;
endfunction

// Print the worst allocation latency of the test
function automatic void report_allocations();
  $display("latency: %s policy, targets at most %0d cycles after budget.valid over %0d periods",
           policy_name(test_policy), alloc_worst, alloc_count);
  if (alloc_count < 10) report_error("fewer than 10 allocations measured");
endfunction

// Print the trim comparison of the test
function automatic void report_trims();
  int unsigned nonzero;
  nonzero = 0;
  foreach (trim_value[i]) if (trim_value[i] != 0) nonzero++;
  $display(
      "hybrid: budget.pkg_trim matched the model in %0d of %0d cycles compared, %0d of %0d periods with a trim",
      trim_checked_cycles - trim_errors, trim_checked_cycles, nonzero, trim_value.size());
  $display("hybrid: a new trim was in force at most %0d cycles after the period start",
           trim_taken_worst);
  if (trim_checked_cycles == 0) report_error("no cycle of the trim compared");
  if (nonzero == 0) report_error("the trim never acted");
endfunction

// Load the rail model with the testbench circuit and run it
task automatic start_rail_model();
  write_rail_coefficients();
  apply_rail_coefficients();
  u_apb.write(REG_RM_HORIZON, 32'h0);
  u_apb.write(REG_RM_CTRL, 32'h1);
  $display("tb: cycle %0d rail model enabled", cycle);
endtask

// Stop the loop and wait until no device request is in flight, so that a
// reset that follows leaves no acknowledge to arrive after it as a stray
task automatic stop_loop_quiet();
  bit quiet;
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'(test_policy << CTRL_POLICY));
  wait_devices_quiet(40000, quiet);
  if (!quiet) report_error("devices still busy 40000 cycles after the loop was stopped");
  $display("tb: cycle %0d loop stopped with the devices quiet", cycle);
endtask

// Require that no regulator or clock channel has faulted
task automatic check_no_device_faults();
  logic [31:0] data;
  u_apb.read(REG_VREG_FAULT, data);
  if (data != 0) report_error($sformatf("VREG_FAULT 0x%08h at the start of a pass", data));
  for (int w = 0; w < (NUM_CORES + 31) / 32; w++) begin
    u_apb.read(REG_CLK_TIMEOUT + 16'(4 * w), data);
    if (data != 0)
      report_error($sformatf("CLK_TIMEOUT[%0d] 0x%08h at the start of a pass", w, data));
    u_apb.read(REG_CLK_STRAY + 16'(4 * w), data);
    if (data != 0) report_error($sformatf("CLK_STRAY[%0d] 0x%08h at the start of a pass", w, data));
  end
endtask

// Program the registers of the test's policy and select it, with the loop running
task automatic start_policy();
  logic [31:0] ctrl;
  check_no_device_faults();
  case (test_policy)
    POLICY_PRIORITY: begin
      for (int w = 0; w < int'(NUM_CORES / 8); w++) begin
        u_apb.write(REG_POL_CLASS + 16'(4 * w), CLASS_PATTERN);
      end
      u_apb.read_check(REG_POL_CLASS + 16'(4 * (NUM_CORES / 8 - 1)), CLASS_PATTERN, '1,
                       "POL_CLASS of the last word");
    end
    POLICY_POWER, POLICY_GRADIENT: begin
      u_apb.write(REG_POL_COUNT, NUM_CORES / 8);
      u_apb.read_check(REG_POL_COUNT, NUM_CORES / 8, '1, "POL_COUNT");
    end
    POLICY_HYBRID: begin
      start_rail_model();
      u_apb.write(REG_POL_HYBRID, {16'(HYBRID_GUARD), 16'(HYBRID_GAIN)});
      u_apb.read_check(REG_POL_HYBRID, {16'(HYBRID_GUARD), 16'(HYBRID_GAIN)}, '1, "POL_HYBRID");
      trim_watch = 1'b1;
    end
    default: ;
  endcase
  ctrl = 32'(init_level << 8) | 32'(test_policy << CTRL_POLICY) | 32'h1;
  u_apb.write(REG_CTRL, ctrl);
  u_apb.read_check(REG_CTRL, ctrl, 32'h0000_0F71, "CTRL with the policy");
  $display("tb: cycle %0d policy %s selected", cycle, policy_name(test_policy));
endtask

// Read the trim register and compare it with the model
task automatic check_trim_read(output longint unsigned trim);
  logic [15:0] addrs[];
  logic [31:0] data[];
  longint unsigned sampled[];
  longint signed expected;
  addrs = new[1];
  addrs[0] = REG_CAP_PKG_TRIM;
  u_apb.read_burst(addrs, data, sampled);
  trim = data[0][29:0];
  expected = trim_expected_at(sampled[0]);
  if (!rst_n) return;
  if (expected < 0) begin
    report_error($sformatf("CAP_PKG_TRIM read in cycle %0d, too close to a period start", sampled[0]
                 ));
  end else if (longint'(trim) != expected || data[0][31:30] != 0) begin
    report_error(
        $sformatf(
        "CAP_PKG_TRIM in cycle %0d reads 0x%0h, expected 0x%0h", sampled[0], data[0], expected));
  end
endtask

// Read the trim twice in each of a number of periods, with the grant and
// estimate, and print them
task automatic follow_trims(int unsigned periods, string what);
  logic [31:0] grant;
  logic [31:0] estimate;
  longint unsigned early;
  longint unsigned late;
  longint unsigned start;
  for (int p = 0; p < int'(periods); p++) begin
    // Take the period in flight if its first read is still ahead
    start = (cycle < period_start) ? period_start :
        period_cycle((cycle - period_start) / PERIOD_CYCLES);
    if (start + TRIM_SETTLE_CYCLES <= cycle) start += PERIOD_CYCLES;
    while (cycle < start + TRIM_SETTLE_CYCLES) @(negedge clk);
    check_trim_read(early);
    while (cycle < start + CAP_RESULT_DELAY + 1) @(negedge clk);
    u_apb.read(REG_PKG_GRANT, grant);
    u_apb.read(REG_PKG_POWER, estimate);
    while (cycle < start + PERIOD_CYCLES - 40) @(negedge clk);
    check_trim_read(late);
    if (late != early) report_error($sformatf("%s: CAP_PKG_TRIM changed inside a period", what));
    $display("tb: %s period %0d plant %.2f W estimate %.2f W grant %.2f W trim %.3f W margin %0d",
             what, p, recent_watts(1), real'(estimate[29:0]) / 65536.0,
             real'(grant[29:0]) / 65536.0, real'(early) / 65536.0, trim_margin[$]);
    hybrid_reads += 2;
    if (early != 0) hybrid_trimmed++;
  end
endtask

// Check that package power stayed below the cap in each of the last periods
function automatic void check_below_cap(int unsigned periods, string what);
  real average;
  real highest;
  highest = 0.0;
  for (int p = 1; p <= int'(periods); p++) begin
    average = average_power(cycle - longint'(p) * PERIOD_CYCLES, PERIOD_CYCLES);
    if (average > highest) highest = average;
  end
  $display(
      "hybrid: %s, package power at most %.2f W over the last %0d periods, cap %.2f W (%.2f %%)",
      what, highest, periods, pkg_cap_watts, 100.0 * (highest - pkg_cap_watts) / pkg_cap_watts);
  if (highest > pkg_cap_watts) begin
    report_error($sformatf(
                 "%s: package power %.2f W above the cap %.2f W", what, highest, pkg_cap_watts));
  end
endfunction

// Hybrid set-point trim against the model in every period, with the rail
// model running, a rail loaded harder, other policies and a new enable
task automatic test_hybrid_trim();
  logic [31:0] data;
  real cap;

  set_equal_load(200);
  test_policy = POLICY_HYBRID;
  watch_allocations();
  bring_up(6.0 * NUM_CORES, SETTLE_KP_PKG, SETTLE_KI_PKG);
  u_apb.read_check(REG_CAP_PKG_TRIM, 32'h0, '1, "CAP_PKG_TRIM under equal share");
  start_policy();
  follow_trims(12, "uncapped");
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(1.2 * full_watts));

  // Cap the package, then load rail 0 harder
  cap = 0.8 * full_watts;
  set_pkg_cap(cap);
  follow_trims(40, "capped");
  check_below_cap(10, "equal load");
  $display("tb: cycle %0d rail 0 loaded harder", cycle);
  for (int c = 0; c < 8; c++) u_cores.set_load(c, 256, 256, 0);
  for (int c = 8; c < int'(NUM_CORES); c++) u_cores.set_load(c, 120, 120, 0);
  follow_trims(40, "rail 0 loaded");
  check_below_cap(10, "rail 0 loaded");

  // A larger guard, then equal share for a while and back
  u_apb.write(REG_POL_HYBRID, {16'(2 * HYBRID_GUARD), 16'(HYBRID_GAIN)});
  $display("tb: cycle %0d guard %0d, gain 0x%04h", cycle, 2 * HYBRID_GUARD, HYBRID_GAIN);
  follow_trims(20, "larger guard");
  check_below_cap(6, "larger guard");
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'h1);
  $display("tb: cycle %0d equal share", cycle);
  follow_trims(6, "equal share");
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'(POLICY_HYBRID << CTRL_POLICY) | 32'h1);
  $display("tb: cycle %0d hybrid again", cycle);
  follow_trims(6, "hybrid again");

  // Stop the loop, then enable it again under the hybrid policy
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'(POLICY_HYBRID << CTRL_POLICY));
  wait_cycles(20);
  u_apb.read(REG_CAP_PKG_TRIM, data);
  if (data != 0) report_error($sformatf("CAP_PKG_TRIM reads 0x%0h with the loop off", data));
  u_apb.write(REG_CTRL, 32'(init_level << 8) | 32'(POLICY_HYBRID << CTRL_POLICY) | 32'h1);
  $display("tb: cycle %0d loop enabled again", cycle);
  follow_trims(12, "enabled again");

  report_allocations();
  report_trims();
  $display("hybrid: CAP_PKG_TRIM read %0d times, %0d periods with a trim", hybrid_reads,
           hybrid_trimmed);
  if (hybrid_trimmed == 0) report_error("CAP_PKG_TRIM never read a trim");
endtask

// Run a policy test by name
task automatic run_policy_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "hybrid_trim": test_hybrid_trim();
    default: known = 1'b0;
  endcase
endtask
