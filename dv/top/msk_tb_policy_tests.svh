// Allocation policy tests

// Policy registers
localparam logic [15:0] REG_POL_COUNT = 16'h0B40;
localparam logic [15:0] REG_POL_HYBRID = 16'h0B44;
localparam logic [15:0] REG_POL_CLASS = 16'h0B80;
localparam logic [15:0] REG_CAP_PKG_TRIM = 16'h01D8;
localparam int unsigned CTRL_POLICY = 4;

// Priority classes, class = core % 4 in every word of eight cores
localparam logic [31:0] CLASS_PATTERN = 32'h3210_3210;

// Hybrid trim of the tests: gain in UQ8.8 W per rail code, guard in signed rail codes
localparam int unsigned HYBRID_GAIN = 16'h0001;
localparam int unsigned HYBRID_GUARD = 16'd400;

// Guard written by start_policy, and whether the settling test sets it
// below every margin it measures uncapped
int signed hybrid_guard = HYBRID_GUARD;
bit hybrid_negative = 1'b0;

// The trim in force is checked from this many cycles after each period start.
// The trim of a period is known only once the margin of the cycle before the
// start is in, so the first cycles of a period are left to the loop's latch.
localparam int unsigned TRIM_SETTLE_CYCLES = 16;

// Configuration in force, rebuilt from the accepted writes
int unsigned shadow_policy;
longint unsigned shadow_pkg_limit;
int unsigned shadow_gain;
int signed shadow_guard;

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
                                               int unsigned gain, int signed guard);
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
          shadow_guard = int'($signed(image[31:16]));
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
task automatic start_policy(int unsigned count = NUM_CORES / 8);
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
      u_apb.write(REG_POL_COUNT, count);
      u_apb.read_check(REG_POL_COUNT, count, '1, "POL_COUNT");
    end
    POLICY_HYBRID: begin
      start_rail_model();
      u_apb.write(REG_POL_HYBRID, {16'(hybrid_guard), 16'(HYBRID_GAIN)});
      u_apb.read_check(REG_POL_HYBRID, {16'(hybrid_guard), 16'(HYBRID_GAIN)}, '1, "POL_HYBRID");
      trim_watch = 1'b1;
    end
    default: ;
  endcase
  ctrl = 32'(init_level << 8) | 32'(test_policy << CTRL_POLICY) | 32'h1;
  u_apb.write(REG_CTRL, ctrl);
  price_armed = 1'b1;
  price_arm_cycle = cycle;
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

// Package controller trace and price check of the settling tests

// Price check bound, in percent of the package cap
localparam real PRICE_MATCH_PERCENT = 2.0;

// Package limit, gains and top, rebuilt from the accepted writes
longint unsigned trace_pkg_limit;
int unsigned shadow_pkg_kp;
int unsigned shadow_pkg_ki;
longint unsigned shadow_pkg_max;

// Package controller of the testbench, run on what the loop latched
bit trace_watch;
bit trace_first;
bit trace_pending;
longint signed trace_integrator;
bit trace_high;
bit trace_low;
longint unsigned trace_start;
longint unsigned trace_power;
longint unsigned trace_limit;
longint unsigned trace_priced_in;
bit trace_saturated_in;
bit trace_moves_in;
bit trace_floored_in;
int unsigned trace_moving;
longint signed trace_delta;
longint unsigned trace_trim;
longint unsigned trace_grant;
int unsigned trace_periods;
int unsigned trace_mismatches;

// Periods whose start found the same levels in force as the one before,
// every committed level reached and every rail at its table voltage, and
// the deltas latched once two such periods have passed
level_t [NUM_CORES-1:0] still_levels;
int unsigned still_run;
bit still_check;
int unsigned still_checked;
int unsigned still_faults;
longint signed still_worst;

// Allocation in force and the window that holds its levels. The check is
// armed by start_policy, after the sequencer's initialization, because the
// levels in force before it are not those the cores run at.
int unsigned alloc_same_run;
bit price_watch;
bit price_armed;
longint unsigned price_arm_cycle;
bit window_armed;
level_t [NUM_CORES-1:0] alloc_levels;
longint unsigned alloc_priced;
logic [NUM_RAILS-1:0] alloc_lowered;
bit alloc_known;
level_t [NUM_CORES-1:0] window_levels;
vrail_t [NUM_RAILS-1:0] window_vforce;
level_t [NUM_CORES-1:0] window_alloc_levels;
longint unsigned window_alloc_priced;
logic [NUM_RAILS-1:0] window_alloc_lowered;
bit window_alloc_known;
bit window_open;
bit window_fresh;
bit window_held;
bit price_queued;
longint unsigned price_queued_value;
int unsigned price_windows;
int unsigned price_held;
int unsigned price_over;
int unsigned price_off_voltage;
int unsigned price_trim_lowered;
real price_worst_watts;
real price_worst_percent;

initial begin
  trace_pkg_limit = 32'h3FFF_FFFF;
  shadow_pkg_kp = 0;
  shadow_pkg_ki = 0;
  shadow_pkg_max = 32'h3FFF_FFFF;
  trace_watch = 1'b0;
  trace_first = 1'b1;
  trace_pending = 1'b0;
  trace_periods = 0;
  trace_mismatches = 0;
  still_run = 0;
  still_check = 1'b0;
  still_checked = 0;
  still_faults = 0;
  still_worst = 0;
  price_watch = 1'b0;
  price_armed = 1'b0;
  alloc_known = 1'b0;
  alloc_same_run = 0;
  window_open = 1'b0;
  window_fresh = 1'b0;
  price_queued = 1'b0;
  price_windows = 0;
  price_held = 0;
  price_over = 0;
  price_off_voltage = 0;
  price_trim_lowered = 0;
  price_worst_watts = 0.0;
  price_worst_percent = 0.0;
end

// Cores whose committed level differs from the level in force
function automatic int unsigned moving_cores();
  int unsigned count;
  count = 0;
  for (int c = 0; c < core_count; c++) begin
    if (u_dut.opstate.committed[c] != u_dut.opstate.level[c]) count++;
  end
  return count;
endfunction

// Whether every rail in force sits at the table voltage of its fastest core's level
function automatic bit rails_at_table_voltage();
  level_t top;
  for (int r = 0; r < NUM_RAILS; r++) begin
    top = 0;
    for (int c = 8 * r; c < 8 * r + 8 && c < core_count; c++) begin
      if (u_dut.opstate.level[c] > top) top = u_dut.opstate.level[c];
    end
    if (u_dut.opstate.vforce[r] != vrail_t'(op_vmin_written[top] * VRAIL_PER_VCODE)) return 1'b0;
  end
  return 1'b1;
endfunction

// Run one period of the package controller and compare its output with the grant
function automatic void trace_step();
  longint signed error;
  longint signed proportional;
  longint signed setpoint;
  longint signed step;
  longint signed top;
  longint signed total;
  longint signed output_value;
  if (trace_first) begin
    trace_integrator = longint'(shadow_pkg_max);
    trace_high = 1'b0;
    trace_low = 1'b0;
    trace_first = 1'b0;
  end
  error = (longint'(trace_limit) - longint'(trace_trim)) - (longint'(trace_power) + trace_delta);
  proportional = (longint'(shadow_pkg_kp) * error) >>> 8;
  step = (longint'(shadow_pkg_ki) * error) >>> 8;
  top = longint'(shadow_pkg_max);
  if (trace_saturated_in && longint'(trace_priced_in) < top) begin
    top = longint'(trace_priced_in);
  end else if (trace_moves_in && error > ((longint'(trace_limit) - longint'(trace_trim)) >>> 3) &&
               trace_integrator < top &&
               longint'(trace_limit) - longint'(trace_trim) < top &&
               !(shadow_pkg_kp == 0 && shadow_pkg_ki == 0)) begin
    setpoint = longint'(trace_limit) - longint'(trace_trim);
    if (trace_integrator > setpoint) setpoint = trace_integrator;
    if (setpoint < top) top = setpoint;
  end

  // Update the integrator
  if (shadow_pkg_kp == 0 && shadow_pkg_ki == 0) begin
    trace_integrator = longint'(shadow_pkg_max);
  end else if (trace_saturated_in && step >= 0) begin
    trace_integrator = top;
  end else begin
    if ((step > 0 && (trace_saturated_in || trace_high)) ||
        (step < 0 && (trace_floored_in || trace_low))) begin
      step = 0;
    end
    trace_integrator = trace_integrator + step;
    if (trace_integrator < 0) trace_integrator = 0;
    if (trace_integrator > top) trace_integrator = top;
  end
  total = proportional + trace_integrator;
  trace_high = total >= longint'(shadow_pkg_max);
  trace_low = total <= 0;
  output_value = total;
  if (output_value < 0) output_value = 0;
  if (output_value > longint'(shadow_pkg_max)) output_value = longint'(shadow_pkg_max);
  if (output_value != longint'(trace_grant)) begin
    trace_mismatches++;
    if (trace_mismatches <= 3) begin
      report_error($sformatf(
                   "cycle %0d: package grant 0x%0h, testbench controller 0x%0h (integrator 0x%0h)",
                   cycle,
                   trace_grant,
                   output_value,
                   trace_integrator
                   ));
    end
  end
endfunction

// Require a zero predictor delta once the levels have held for two periods
function automatic void check_still_delta();
  longint signed size;
  still_checked++;
  size = (trace_delta < 0) ? -trace_delta : trace_delta;
  if (size > still_worst) still_worst = size;
  if (trace_delta != 0) begin
    still_faults++;
    if (still_faults <= 3) begin
      report_error($sformatf(
                   "period starting in cycle %0d: predictor delta %.3f W after two periods of held levels",
                   trace_start,
                   real'(trace_delta) / 65536.0
                   ));
    end
  end
endfunction

// Print the period's line once its allocation is out
function automatic void trace_print();
  $display(
      "period: cycle %0d set point %.3f W grant %.3f W integrator %.3f W priced %.3f W measured %.3f W delta %.3f W saturated %0d moves used %0d floored %0d moving %0d",
      trace_start, real'(longint'(trace_limit) - longint'(trace_trim)) / 65536.0,
      real'(trace_grant) / 65536.0, real'(trace_integrator) / 65536.0,
      real'(u_dut.budget.pkg_priced) / 65536.0, real'(trace_power) / 65536.0,
      real'(trace_delta) / 65536.0, u_dut.budget.pkg_saturated, u_dut.budget.pkg_moves_used,
      u_dut.budget.pkg_floored, trace_moving);
  trace_periods++;
endfunction

// Rails whose top level the allocation's trim pass lowered. Their cores keep
// the price of the rail's old voltage while the sequencer lowers the rail,
// so the allocator chapter puts their windows outside the price bound.
function automatic logic [NUM_RAILS-1:0] trim_lowered_rails();
  logic [NUM_RAILS-1:0] lowered;
  level_t filled_top;
  level_t final_top;
  lowered = '0;
  if (!u_dut.u_allocator.trim_keep) return lowered;
  for (int r = 0; r < NUM_RAILS; r++) begin
    filled_top = 0;
    final_top = 0;
    for (int c = 8 * r; c < 8 * r + 8 && c < core_count; c++) begin
      if (u_dut.target.level[c] > final_top) final_top = u_dut.target.level[c];
      if (u_dut.target.level[c] + level_t'(u_dut.u_allocator.trim_taken[c]) > filled_top) begin
        filled_top = u_dut.target.level[c] + level_t'(u_dut.u_allocator.trim_taken[c]);
      end
    end
    lowered[r] = filled_top > final_top;
  end
  return lowered;
endfunction

// Compare a window's estimate with the price of the allocation whose levels it held
function automatic void price_compare(longint unsigned estimate, longint unsigned priced);
  real difference;
  real percent;
  real cap;
  difference = real'(longint'(estimate) - longint'(priced)) / 65536.0;
  if (difference < 0.0) difference = -difference;
  cap = real'(trace_pkg_limit) / 65536.0;
  percent = 100.0 * difference / cap;
  price_windows++;
  if (difference > price_worst_watts) begin
    price_worst_watts = difference;
    price_worst_percent = percent;
  end
  if (percent > PRICE_MATCH_PERCENT) begin
    price_over++;
    if (price_over <= 3) begin
      report_error($sformatf(
                   "cycle %0d: window estimate %.3f W, price of its levels %.3f W, %.2f %% of the %.2f W cap",
                   cycle,
                   real'(estimate) / 65536.0,
                   real'(priced) / 65536.0,
                   percent,
                   cap
                   ));
    end
  end
endfunction

// Follow the package controller, the allocations and the windows
always @(posedge clk) begin
  level_t [NUM_CORES-1:0] now_levels;
  logic [31:0] image;
  if (!rst_n) begin
    trace_pkg_limit = 32'h3FFF_FFFF;
    shadow_pkg_kp = 0;
    shadow_pkg_ki = 0;
    shadow_pkg_max = 32'h3FFF_FFFF;
    trace_first = 1'b1;
    trace_pending = 1'b0;
    still_run = 0;
    still_check = 1'b0;
    price_armed = 1'b0;
    alloc_known = 1'b0;
    alloc_lowered = '0;
    alloc_same_run = 0;
    window_open = 1'b0;
    window_fresh = 1'b0;
    price_queued = 1'b0;
  end else begin
    if (!loop_running) begin
      trace_first = 1'b1;
      trace_pending = 1'b0;
    end

    // Latch the controller's inputs at a period start
    if (u_dut.status.period_tick) begin
      trace_start = cycle;
      trace_power = u_dut.est.pkg_power;
      trace_limit = trace_pkg_limit;
      trace_priced_in = u_dut.budget.pkg_priced;
      trace_saturated_in = u_dut.budget.pkg_saturated;
      trace_moves_in = u_dut.budget.pkg_moves_used;
      trace_floored_in = u_dut.budget.pkg_floored;
      trace_moving = moving_cores();
      if (!price_armed) begin
        still_run = 0;
      end else if (trace_moving == 0 && rails_at_table_voltage() && still_run > 0 &&
                   u_dut.opstate.level == still_levels) begin
        still_run++;
      end else begin
        still_run = (trace_moving == 0 && rails_at_table_voltage()) ? 1 : 0;
      end
      still_levels = u_dut.opstate.level;
      still_check = still_run >= 3 && price_armed;
    end

    // Run the controller on its result
    if (u_dut.budget.valid) begin
      trace_delta = longint'(u_dut.budget.pkg_used_delta);
      trace_trim = u_dut.budget.pkg_trim;
      trace_grant = u_dut.budget.pkg_grant;
      trace_step();
      if (still_check && trace_watch) check_still_delta();
      trace_pending = 1'b1;
    end

    // Take the allocation and print the period
    if (u_dut.target.valid) begin
      if (alloc_known && u_dut.target.level == alloc_levels) alloc_same_run++;
      else alloc_same_run = 0;
      if (cut_watch) check_cut_allocation();
      alloc_levels = u_dut.target.level;
      alloc_priced = u_dut.budget.pkg_priced;
      alloc_lowered = trim_lowered_rails();
      alloc_known = price_armed && cycle >= price_arm_cycle + 3 * WINDOW_CYCLES;
      if (trace_pending && trace_watch) trace_print();
      trace_pending = 1'b0;
    end

    // Compare a window that held an allocation's levels with its price
    if (u_dut.est.window_done && price_queued) begin
      price_queued = 1'b0;
      if (price_watch && u_dut.est.gated == '0) begin
        price_compare(u_dut.est.pkg_power, price_queued_value);
      end
    end

    // Follow the levels in force over each window
    now_levels = u_dut.opstate.level;
    if (window_fresh) begin
      window_levels = now_levels;
      window_vforce = u_dut.opstate.vforce;
      window_alloc_levels = alloc_levels;
      window_alloc_priced = alloc_priced;
      window_alloc_lowered = alloc_lowered;
      window_alloc_known = alloc_known && alloc_priced != 0;
      window_armed = price_armed;
      window_held = rails_at_table_voltage();
      window_fresh = 1'b0;
      window_open = 1'b1;
    end else if (window_open) begin
      window_held &= now_levels == window_levels && u_dut.opstate.vforce == window_vforce;
    end
    if (u_dut.est.window_close) begin
      if (window_open && window_alloc_known && window_armed && loop_running && price_watch) begin
        if (window_levels == window_alloc_levels && now_levels == window_levels &&
            u_dut.opstate.vforce == window_vforce) begin
          price_held++;
          if (!window_held) begin
            price_off_voltage++;
          end else if (window_alloc_lowered != '0) begin
            price_trim_lowered++;
          end else begin
            price_queued = 1'b1;
            price_queued_value = window_alloc_priced;
          end
        end
      end
      window_fresh = 1'b1;
    end

    // Take the package gains and top written at this edge
    if (psel && penable && pready && pwrite && !pslverr) begin
      case (paddr)
        REG_CAP_PKG_LIMIT: begin
          image = merge_lanes(32'(trace_pkg_limit), pwdata, pstrb);
          trace_pkg_limit = image[29:0];
        end
        REG_CAP_PKG_GAIN: begin
          image = merge_lanes({16'(shadow_pkg_ki), 16'(shadow_pkg_kp)}, pwdata, pstrb);
          shadow_pkg_kp = image[15:0];
          shadow_pkg_ki = image[31:16];
        end
        REG_CAP_PKG_MAX: begin
          image = merge_lanes(32'(shadow_pkg_max), pwdata, pstrb);
          shadow_pkg_max = image[29:0];
        end
        default: ;
      endcase
    end
  end
end

// Start the trace and the price check
function automatic void watch_settling();
  trace_watch = 1'b1;
  price_watch = 1'b1;
  trace_periods = 0;
  trace_mismatches = 0;
  still_checked = 0;
  still_faults = 0;
  still_worst = 0;
  price_windows = 0;
  price_held = 0;
  price_over = 0;
  price_off_voltage = 0;
  price_trim_lowered = 0;
  price_worst_watts = 0.0;
  price_worst_percent = 0.0;
endfunction

// Print the worst price difference and the controller comparison
function automatic void report_settling();
  $display(
      "pricing: %0d windows held an allocation's levels, %0d compared with its price (%0d with a rail off its table voltage, %0d with a rail the trim pass lowered), worst difference %.3f W (%.2f %% of the cap, bound %.1f %%), %0d above the bound",
      price_held, price_windows, price_off_voltage, price_trim_lowered, price_worst_watts,
      price_worst_percent,
      PRICE_MATCH_PERCENT, price_over);
  $display("period: %0d periods traced, %0d grants off the testbench controller", trace_periods,
           trace_mismatches);
  $display("predictor: %0d periods after two periods of held levels, %0d with a delta, largest %.3f W",
           still_checked, still_faults, real'(still_worst) / 65536.0);
  if (price_windows == 0) report_error("no window held an allocation's levels to compare");
  if (price_over > 3) begin
    report_error($sformatf(
                 "pricing: %0d windows above the bound, the first 3 printed, worst %.3f W (%.2f %% of the cap)",
                 price_over,
                 price_worst_watts,
                 price_worst_percent
                 ));
  end
  if (trace_periods == 0) report_error("no period traced");
endfunction

// Margin the negative guard keeps below the lowest margin measured uncapped, rail codes
localparam int signed GUARD_BELOW_MARGIN = 200;

// First period whose trim the negative guard must hold at 0, per pass
int unsigned guard_first_trim[$];

// Set the guard below the lowest rail margin of the last periods, uncapped
task automatic set_guard_below_margins(int unsigned periods);
  int signed lowest;
  lowest = trim_margin[$];
  for (int i = 0; i < int'(periods) && i < trim_margin.size(); i++) begin
    if (trim_margin[trim_margin.size()-1-i] < lowest) lowest = trim_margin[trim_margin.size()-1-i];
  end
  hybrid_guard = lowest - GUARD_BELOW_MARGIN;
  if (hybrid_guard < -32768) hybrid_guard = -32768;
  u_apb.write(REG_POL_HYBRID, {16'(hybrid_guard), 16'(HYBRID_GAIN)});
  guard_first_trim.push_back(trim_value.size() + 1);
  $display("tb: cycle %0d lowest rail margin %0d codes over %0d uncapped periods, guard %0d codes",
           cycle, lowest, periods, hybrid_guard);
endtask

// Require a zero trim in every period under the negative guard
function automatic void report_guard_trims();
  int unsigned checked;
  int unsigned trimmed_periods;
  int unsigned pass_end;
  checked = 0;
  trimmed_periods = 0;
  foreach (guard_first_trim[p]) begin
    pass_end = (p + 1 < guard_first_trim.size()) ? guard_first_trim[p+1] : trim_value.size();
    for (int i = int'(guard_first_trim[p]); i < int'(pass_end) && i < trim_value.size(); i++) begin
      checked++;
      if (trim_value[i] != 0) begin
        trimmed_periods++;
        if (trimmed_periods <= 3) begin
          report_error($sformatf("period starting in cycle %0d: trim %.3f W under guard %0d, margin %0d",
                                 trim_start[i], real'(trim_value[i]) / 65536.0, hybrid_guard,
                                 trim_margin[i]));
        end
      end
    end
  end
  $display("hybrid: negative guard, %0d of %0d periods under load with a trim", trimmed_periods,
           checked);
  if (guard_first_trim.size() == 0 || checked == 0) report_error("no period under the negative guard");
endfunction

// Budget cuts inside the Power and Gradient band: the scopes cut and the
// allocations checked against them
bit cut_watch;
int signed cut_core;
int signed cut_rail;
int unsigned cut_checked;
int unsigned cut_faults;

initial begin
  cut_watch = 1'b0;
  cut_core = -1;
  cut_rail = -1;
  cut_checked = 0;
  cut_faults = 0;
end

// Report one allocation that prices a scope above its budget
function automatic void cut_fault(string text);
  cut_faults++;
  if (cut_faults <= 5) report_error($sformatf("cycle %0d: %s", cycle, text));
endfunction

// Check that an allocation prices the package and the cut scopes within their budgets
function automatic void check_cut_allocation();
  cut_checked++;
  if (u_dut.budget.pkg_priced > u_dut.budget.pkg_grant && !u_dut.budget.pkg_floored) begin
    cut_fault($sformatf("package priced %.3f W above its grant %.3f W",
                        real'(u_dut.budget.pkg_priced) / 65536.0,
                        real'(u_dut.budget.pkg_grant) / 65536.0));
  end
  if (cut_core >= 0 && u_dut.budget.thermal_priced[cut_core] > u_dut.budget.thermal_budget[cut_core] &&
      u_dut.target.reason[cut_core] != LIMIT_FLOOR) begin
    cut_fault($sformatf("core %0d at level %0d priced %.3f W above its thermal budget %.3f W",
                        cut_core, u_dut.target.level[cut_core],
                        real'(u_dut.budget.thermal_priced[cut_core]) / 65536.0,
                        real'(u_dut.budget.thermal_budget[cut_core]) / 65536.0));
  end
  if (cut_rail >= 0 && u_dut.budget.rail_priced[cut_rail] > u_dut.budget.rail_budget[cut_rail] &&
      !u_dut.budget.rail_floored[cut_rail]) begin
    cut_fault($sformatf("rail %0d priced %.3f W above its budget %.3f W", cut_rail,
                        real'(u_dut.budget.rail_priced[cut_rail]) / 65536.0,
                        real'(u_dut.budget.rail_budget[cut_rail]) / 65536.0));
  end
endfunction

// Follow periods until the allocations have kept every level for a run of
// them. Inside the band the fill and trim passes still run and can move a
// level, so a run that does not come is printed and the cut goes ahead.
task automatic wait_band(int unsigned limit, string what);
  int unsigned periods;
  periods = 0;
  while (alloc_same_run < 3 && periods < limit) begin
    follow_step(1);
    periods++;
  end
  if (alloc_same_run >= 3) begin
    $display("band: cycle %0d %s, levels held over %0d allocations after %0d periods", cycle, what,
             alloc_same_run + 1, periods);
  end else begin
    $display("band: cycle %0d %s, levels still moving after %0d periods", cycle, what, limit);
  end
endtask

// Thermal and rail budget cuts while Power or Gradient holds the package in its band
task automatic test_band_cut();
  logic [31:0] data;
  logic [31:0] top;
  int unsigned hottest;
  int unsigned level_before;
  real current_before;
  real limit_amps;
  real current_after;

  if (test_policy != POLICY_POWER && test_policy != POLICY_GRADIENT) begin
    report_error("band_cut runs under the Power or Gradient policy");
  end
  set_equal_load(200);
  watch_allocations();
  watch_settling();
  bring_up_observed(6.0 * NUM_CORES);
  u_apb.write(REG_CAP_PKG_GAIN, {16'(SETTLE_KI_PKG), 16'(SETTLE_KP_PKG)});
  start_policy();
  resync_periods();
  follow_step(12);
  full_watts = recent_watts(4);
  $display("tb: uncapped package power %.2f W", full_watts);

  // Bring the rail budgets' top near the largest rail power, so that a rail
  // limit acts within a few periods
  top = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    u_apb.read(rail_reg(r, RAIL_POWER), data);
    if (data[26:0] > top) top = data[26:0];
  end
  u_apb.write(REG_CAP_RAIL_MAX, top + top / 4);
  u_apb.write(REG_CAP_CORE_MAX, watts_code(2.0 * full_watts / NUM_CORES));
  hottest = 0;
  for (int c = 0; c < core_count; c++) begin
    if ((filter_state[c] >> TEMP_FILT_FRAC) > hottest) hottest = filter_state[c] >> TEMP_FILT_FRAC;
  end
  u_apb.write(REG_CAP_THERM_LIMIT, hottest + 16);
  u_apb.write(REG_CAP_PKG_MAX, watts_code(1.2 * full_watts));
  set_pkg_cap(0.8 * full_watts);
  follow_step(30);
  wait_band(30, "before the thermal cut");

  // Heat core 1's sensor past the thermal limit
  cut_core = 1;
  cut_watch = 1'b1;
  level_before = u_dut.target.level[1];
  u_plant.sensor_offset_c[1] = 12.0;
  $display("tb: cycle %0d core 1 at level %0d, its sensor 12 C high, limit code %0d", cycle,
           level_before, hottest + 16);
  follow_step(10);
  u_apb.read(core_reg(1, CORE_THERM_BUDGET), data);
  $display("band: core 1 at target %0d after the thermal cut, thermal budget %.3f W",
           u_dut.target.level[1], real'(data[23:0]) / 65536.0);
  if (u_dut.target.level[1] >= level_before) begin
    report_error($sformatf("thermal cut: core 1 still at level %0d, from %0d",
                           u_dut.target.level[1], level_before));
  end
  cut_watch = 1'b0;
  cut_core = -1;
  u_plant.sensor_offset_c[1] = 0.0;
  $display("tb: cycle %0d core 1 sensor back to normal", cycle);
  follow_step(12);
  wait_band(30, "before the rail cut");

  // Cut rail 0's current limit to 70 % of what it draws
  u_apb.read(rail_reg(0, RAIL_CURRENT), data);
  current_before = real'(data[26:0]) / 65536.0;
  limit_amps = 0.7 * current_before;
  cut_rail = 0;
  cut_watch = 1'b1;
  u_apb.write(REG_CAP_RAIL_LIMIT, watts_code(limit_amps));
  $display("tb: cycle %0d rail 0 draws %.3f A, limit %.3f A", cycle, current_before, limit_amps);
  follow_step(25);
  u_apb.read(rail_reg(0, RAIL_CURRENT), data);
  current_after = real'(data[26:0]) / 65536.0;
  $display("band: rail 0 at %.3f A after the rail cut, limit %.3f A (%.2f %%)", current_after,
           limit_amps, 100.0 * (current_after - limit_amps) / limit_amps);
  if (current_after > 0.85 * current_before) begin
    report_error($sformatf("rail cut: rail 0 still at %.3f A of %.3f A, limit %.3f A",
                           current_after, current_before, limit_amps));
  end
  cut_watch = 1'b0;
  $display("band: %0d allocations checked after the cuts, %0d priced a scope above its budget",
           cut_checked, cut_faults);
  if (cut_checked < 20) report_error("fewer than 20 allocations checked after the cuts");
  report_allocations();
  report_settling();
endtask

// Mass wake with the loop on

// Wake level of the mass wake and periods measured after it
localparam int unsigned MASS_WAKE_LEVEL = 2;
localparam int unsigned MASS_WAKE_PERIODS = 50;

// Every core gated and woken in one cycle at 60 % of full power, under the
// policy of +policy=N with +pol_count=N cores moved per period
task automatic test_wake_policy();
  logic [NUM_CORES-1:0] all_cores;
  int unsigned count;
  string load;
  string label;
  bit trimmed;
  longint unsigned when;
  longint unsigned wake;
  real cap_watts;
  real settled_watts;
  real average;
  real peak;
  int unsigned peak_period;

  count = 1;
  void'($value$plusargs("pol_count=%d", count));
  if (count == 0 || count > 63) report_error($sformatf("+pol_count=%0d does not fit POL_COUNT", count));
  load = "equal";
  void'($value$plusargs("load=%s", load));
  if (load != "equal" && load != "unequal") report_error($sformatf("+load=%s is no load", load));
  trimmed = test_policy == POLICY_HYBRID;
  label = $sformatf("%s policy, pol_count %0d, %s load, mass wake", policy_name(test_policy), count,
                    load);
  all_cores = '1;

  // Bring up with the ramp limiter at its fastest
  if (load == "unequal") set_unequal_load();
  else set_equal_load(200);
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  bring_up_observed(6.0 * NUM_CORES);
  u_idle.grant_limit = ramp_bound();
  u_idle.init_done = 1'b1;
  $display("tb: ramp limiter %0d slots, hold %0d cycles, bucket 0x%0h, refill 0x%0h, grant bound %0d cycles",
           ramp_max, ramp_time, ramp_size, ramp_rate, ramp_bound());

  // Climb to full power under equal share with no package top, because Power
  // and Gradient at a count of 1 would take hundreds of periods to get there
  u_apb.write(REG_CAP_PKG_MAX, 32'h3FFF_FFFF);
  u_apb.write(REG_CAP_PKG_GAIN, {16'(SETTLE_KI_PKG), 16'(SETTLE_KP_PKG)});
  u_apb.write(REG_IDLE_TIMEOUT, 32'h1000);
  u_apb.write(REG_IDLE_WAKE, MASS_WAKE_LEVEL);
  wait_periods(12);

  // Select the policy and measure full power
  start_policy(count);
  if (test_policy != POLICY_POWER && test_policy != POLICY_GRADIENT) begin
    u_apb.write(REG_POL_COUNT, count);
  end
  resync_periods();
  wait_periods(8);
  full_watts = recent_watts(4);
  $display("tb: cycle %0d uncapped package power %.2f W", cycle, full_watts);

  // Cap at 60 % with the settling test's top and let the loop settle
  u_apb.write(REG_CAP_PKG_MAX, watts_code(1.2 * full_watts));
  cap_watts = 0.6 * full_watts;
  trace_watch = 1'b1;
  set_pkg_cap(cap_watts);
  wait_periods(30);
  settled_watts = recent_watts(4);
  $display("tb: cycle %0d package power %.2f W before the gating, %.2f %% from the cap", cycle,
           settled_watts, 100.0 * (settled_watts - cap_watts) / cap_watts);

  // Gate every core, then wake all of them in one cycle
  power_gate(all_cores);
  $display("tb: cycle %0d every core power-gated", cycle);
  wait_periods(3);
  pulse_wake(all_cores, when);
  wake = when + 1;
  $display("tb: cycle %0d every core woken", when);
  wait_idle_all(all_cores, msk_tb_idle_pkg::ST_ACTIVE, 4 * ramp_bound() + 100,
                "mass wake with the loop on");
  $display("tb: cycle %0d every core running", cycle);

  // Print the plant power of each period after the wake
  while (cycle < wake + MASS_WAKE_PERIODS * PERIOD_CYCLES) @(negedge clk);
  peak = 0.0;
  peak_period = 0;
  for (int p = 0; p < int'(MASS_WAKE_PERIODS); p++) begin
    average = average_power(wake + longint'(p) * PERIOD_CYCLES, PERIOD_CYCLES);
    $display("wake_policy: period %0d after the wake, package power %.2f W, %.2f %% of the cap", p,
             average, 100.0 * average / cap_watts);
    if (average > peak) begin
      peak = average;
      peak_period = p;
    end
  end
  $display("wake_policy: cap %.2f W, highest period average %.2f W in period %0d, %.2f %% above the cap",
           cap_watts, peak, peak_period, 100.0 * (peak - cap_watts) / cap_watts);

  // At most 3 % over the cap and within 1 % in 40 periods, from the wake
  measure_step(cap_watts, 0.0, wake, MASS_WAKE_PERIODS, label, trimmed);
  trace_watch = 1'b0;
  $display("period: %0d periods traced, %0d grants off the testbench controller", trace_periods,
           trace_mismatches);
  $display("predictor: %0d periods after two periods of held levels, %0d with a delta, largest %.3f W",
           still_checked, still_faults, real'(still_worst) / 65536.0);
  if (trace_periods == 0) report_error("no period traced");
endtask

// Run a policy test by name
task automatic run_policy_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "hybrid_trim": test_hybrid_trim();
    "band_cut": test_band_cut();
    "wake_policy": test_wake_policy();
    "guard_settle": begin
      hybrid_negative = 1'b1;
      test_settle();
    end
    default: known = 1'b0;
  endcase
endtask
