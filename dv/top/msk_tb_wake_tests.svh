// Mass-wake tests of the rail and package limits

// Share of each rail's steady current taken as its limit
localparam real WAKE_RAIL_SHARE = 0.6;

// Bounds on a rail's current after the wake, in percent of its limit
localparam real WAKE_OVER_PERCENT = 3.0;
localparam real WAKE_BAND_PERCENT = 1.0;

// Gains of the wake tests, {KI, KP} in UQ8.8
localparam logic [31:0] WAKE_PKG_GAIN = 32'h0040_0020;
localparam logic [31:0] WAKE_SCOPE_GAIN = 32'h0080_0040;

// Rail limits as written, 2^-16 A
longint unsigned wake_rail_limit[NUM_RAILS];

// Plant rail current summed over a span, and per period from the wake on,
// as the plant power over the regulator output and at the decoupling node
real rail_span_sum[NUM_RAILS];
longint unsigned rail_span_cycles;
bit wake_measuring;
longint unsigned wake_first;
real wake_set_sum[NUM_RAILS][MASS_WAKE_PERIODS];
real wake_node_sum[NUM_RAILS][MASS_WAKE_PERIODS];

// Per-period trace of every rail controller
bit rail_trace_watch;
bit rail_trace_open;
bit rail_trace_result;
longint unsigned rail_trace_start;
real rail_trace_sum[NUM_RAILS];
int unsigned rail_trace_cycles;
rail_current_t rail_trace_current[NUM_RAILS];
longint signed rail_trace_delta[NUM_RAILS];
budget_t rail_trace_budget[NUM_RAILS];
budget_t rail_trace_integ[NUM_RAILS];
int unsigned rail_trace_lines;

initial begin
  rail_span_cycles = 0;
  wake_measuring = 1'b0;
  wake_first = 0;
  rail_trace_watch = 1'b0;
  rail_trace_open = 1'b0;
  rail_trace_result = 1'b0;
  rail_trace_cycles = 0;
  rail_trace_lines = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    wake_rail_limit[r] = 0;
    rail_span_sum[r] = 0.0;
    rail_trace_sum[r] = 0.0;
    for (int p = 0; p < int'(MASS_WAKE_PERIODS); p++) begin
      wake_set_sum[r][p]  = 0.0;
      wake_node_sum[r][p] = 0.0;
    end
  end
end

// Plant power of a rail's cores over its regulator output, in amperes
function automatic real rail_set_amps(int unsigned rail);
  real watts;
  real volts;
  watts = 0.0;
  for (int c = 8 * rail; c < 8 * rail + 8 && c < core_count; c++) watts += u_plant.core_power[c];
  volts = real'(rail_voltage[rail]) * 25.0e-6;
  return (volts > 0.2) ? watts / volts : watts / 0.2;
endfunction

// Print one period of every rail controller, numbered from the wake
function automatic void rail_trace_print();
  longint signed period;
  real plant;
  if (rail_trace_start >= wake_first) begin
    period = longint'((rail_trace_start - wake_first) / PERIOD_CYCLES);
  end else begin
    period = -longint'((wake_first - rail_trace_start + PERIOD_CYCLES - 1) / PERIOD_CYCLES);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    plant = (rail_trace_cycles == 0) ? 0.0 : rail_trace_sum[r] / real'(rail_trace_cycles);
    $display(
        "rail_period: cycle %0d period %0d rail %0d limit %.3f A plant %.3f A estimate %.3f A delta %.3f A budget %.3f W integrator %.3f W priced %.3f W saturated %0d floored %0d moves used %0d package moves used %0d",
        rail_trace_start, period, r, real'(wake_rail_limit[r]) / 65536.0, plant,
        real'(rail_trace_current[r]) / 65536.0, real'(rail_trace_delta[r]) / 65536.0,
        real'(rail_trace_budget[r]) / 65536.0, real'(rail_trace_integ[r]) / 65536.0,
        real'(u_dut.budget.rail_priced[r]) / 65536.0, u_dut.budget.rail_saturated[r],
        u_dut.budget.rail_floored[r], u_dut.budget.rail_moves_used[r], u_dut.budget.pkg_moves_used);
  end
  rail_trace_lines++;
endfunction

// Sum the plant rail currents and follow each period of the rail controllers
always @(posedge clk) begin
  real set_amps;
  longint unsigned index;
  for (int r = 0; r < NUM_RAILS; r++) begin
    set_amps = rail_set_amps(r);
    rail_span_sum[r] += set_amps;
    rail_trace_sum[r] += set_amps;
    if (wake_measuring && cycle >= wake_first) begin
      index = (cycle - wake_first) / PERIOD_CYCLES;
      if (index < MASS_WAKE_PERIODS) begin
        wake_set_sum[r][index] += set_amps;
        wake_node_sum[r][index] += u_rail.load_amps[r];
      end
    end
  end
  rail_span_cycles++;
  rail_trace_cycles++;

  // Print the period that ends here with the allocation it made, then latch the next
  if (rst_n && u_dut.status.period_tick) begin
    if (rail_trace_open && rail_trace_result && rail_trace_watch && wake_measuring) begin
      rail_trace_print();
    end
    rail_trace_open = 1'b1;
    rail_trace_result = 1'b0;
    rail_trace_start = cycle;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_trace_current[r] = u_dut.est.rail_current[r];
      rail_trace_sum[r] = 0.0;
    end
    rail_trace_cycles = 0;
  end
  if (rst_n && u_dut.budget.valid) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_trace_delta[r]  = longint'(u_dut.budget.rail_used_delta[r]);
      rail_trace_budget[r] = u_dut.budget.rail_budget[r];
      rail_trace_integ[r]  = u_dut.u_capping.integ_q[1+r];
    end
    rail_trace_result = 1'b1;
  end
  if (!rst_n || !loop_running) rail_trace_open = 1'b0;
end

// Start the span sums from zero
function automatic void clear_rail_span();
  for (int r = 0; r < NUM_RAILS; r++) rail_span_sum[r] = 0.0;
  rail_span_cycles = 0;
endfunction

// Take the POL_COUNT and load of a wake test from its plusargs
function automatic void wake_options(output int unsigned count, output string load);
  count = 1;
  void'($value$plusargs("pol_count=%d", count));
  if (count == 0 || count > 63) report_error($sformatf("+pol_count=%0d does not fit POL_COUNT", count));
  load = "equal";
  void'($value$plusargs("load=%s", load));
  if (load != "equal" && load != "unequal" && load != "quarters") begin
    report_error($sformatf("+load=%s is no load", load));
  end
endfunction

// Activity of the quarters load: in each group of four cores 1.0, 0.6, 0.3
// and 0.1 of one base rate
localparam int unsigned QUARTERS_BASE_Q8 = 240;

function automatic void set_quarters_load();
  int unsigned share[4] = '{10, 6, 3, 1};
  for (int c = 0; c < core_count; c++) begin
    u_cores.set_load(c, QUARTERS_BASE_Q8 * share[c % 4] / 10, 0, 0);
    u_cores.quiet_q8[c] = u_cores.busy_q8[c];
  end
endfunction

// With +climb=policy the test's policy runs from the enable on. With
// +temp=N every die is pinned at the temperature of code N and every sensor
// reads N. Otherwise the cores climb under equal share
// first and the plant's temperatures are read
bit wake_policy_climb;

function automatic void wake_climb_options();
  string climb;
  int unsigned code;
  climb = "equal";
  void'($value$plusargs("climb=%s", climb));
  if (climb != "equal" && climb != "policy") report_error($sformatf("+climb=%s is no climb", climb));
  wake_policy_climb = climb == "policy";
  if ($value$plusargs("temp=%d", code)) begin
    if (code > 1023) report_error($sformatf("+temp=%0d is no temperature code", code));
    for (int c = 0; c < core_count; c++) begin
      u_plant.held_code[c] = code;
      u_plant.held[c] = 1'b1;
      u_plant.pinned_c[c] = real'(code) / 4.0 - 40.0;
      u_plant.pinned[c] = 1'b1;
    end
  end
endfunction

// Bring the block up with the ramp limiter at its fastest, climb to full
// power under equal share, then select the test's policy
task automatic wake_bring_up(int unsigned count, string load);
  wake_climb_options();
  if (load == "unequal") set_unequal_load();
  else if (load == "quarters") set_quarters_load();
  else set_equal_load(200);
  ramp_reset_values();
  u_idle.init_done = 1'b0;
  bring_up_observed(6.0 * NUM_CORES);
  u_idle.grant_limit = ramp_bound();
  u_idle.init_done = 1'b1;
  $display("tb: ramp limiter %0d slots, hold %0d cycles, bucket 0x%0h, refill 0x%0h, grant bound %0d cycles",
           ramp_max, ramp_time, ramp_size, ramp_rate, ramp_bound());

  // Lift the package limit and top, and set the gains and the wake
  u_apb.write(REG_CAP_PKG_MAX, 32'h3FFF_FFFF);
  u_apb.write(REG_CAP_PKG_LIMIT, 32'h3FFF_FFFF);
  u_apb.write(REG_CAP_PKG_GAIN, WAKE_PKG_GAIN);
  u_apb.write(REG_CAP_RAIL_GAIN, WAKE_SCOPE_GAIN);
  u_apb.write(REG_CAP_THERM_GAIN, WAKE_SCOPE_GAIN);
  u_apb.write(REG_IDLE_TIMEOUT, 32'h1000);
  u_apb.write(REG_IDLE_WAKE, MASS_WAKE_LEVEL);
  $display("tb: cycle %0d package limit lifted, gains 0x%08h and 0x%08h, wake level %0d", cycle,
           WAKE_PKG_GAIN, WAKE_SCOPE_GAIN, MASS_WAKE_LEVEL);

  // Climb under equal share, because Power and Gradient at a count of 1
  // would take hundreds of periods to get there, unless the test's policy
  // runs from the start
  if (!wake_policy_climb) wait_periods(12);
  start_policy(count);
  if (test_policy != POLICY_POWER && test_policy != POLICY_GRADIENT) begin
    u_apb.write(REG_POL_COUNT, count);
  end
  resync_periods();
endtask

// Gate every core, hold them gated for a number of cycles, then wake all of
// them in one cycle and measure from the cycle after the wake
task automatic wake_every_core(longint unsigned gated_cycles, output longint unsigned wake);
  logic [NUM_CORES-1:0] all_cores;
  longint unsigned when;
  all_cores = '1;
  power_gate(all_cores);
  $display("tb: cycle %0d every core power-gated", cycle);
  wait_cycles(gated_cycles);
  pulse_wake(all_cores, when);
  wake = when + 1;
  wake_first = wake;
  wake_measuring = 1'b1;
  $display("tb: cycle %0d every core woken", when);
  wait_idle_all(all_cores, msk_tb_idle_pkg::ST_ACTIVE, 4 * ramp_bound() + 100,
                "mass wake with the loop on");
  $display("tb: cycle %0d every core running", cycle);
endtask

// Mass wake with every rail held by its current limit
task automatic test_wake_rail();
  logic [31:0] current;
  int unsigned count;
  string load;
  longint unsigned wake;
  real limit;
  real average;
  real node_average;
  real final_average;
  real node_share;
  real peak;
  real over;
  int unsigned peak_period;
  int settled_at;
  int unsigned limit_windows;
  int unsigned settle_periods;

  wake_options(count, load);
  $display("tb: wake_rail under the %s policy, pol_count %0d, %s load", policy_name(test_policy),
           count, load);
  wake_bring_up(count, load);

  // Hold the load until power is steady (+limit_windows=N windows), then
  // limit every rail to 60 % of its current
  limit_windows = 24;
  void'($value$plusargs("limit_windows=%d", limit_windows));
  if (limit_windows < 4) report_error($sformatf("+limit_windows=%0d is below 4", limit_windows));
  settle_periods = 30;
  void'($value$plusargs("settle_periods=%d", settle_periods));
  wait_windows(limit_windows - 4);
  clear_rail_span();
  wait_windows(4);
  $display("tb: cycle %0d steady package power %.2f W", cycle, recent_watts(4));
  for (int r = 0; r < NUM_RAILS; r++) begin
    u_apb.read(rail_reg(r, RAIL_CURRENT), current);
    wake_rail_limit[r] = longint'(real'(current[26:0]) * WAKE_RAIL_SHARE);
    u_apb.write(REG_CAP_RAIL_LIMIT + 16'(4 * r), 32'(wake_rail_limit[r]));
    $display("tb: cycle %0d rail %0d current %.3f A, plant %.3f A over the last 4 windows, limit %.3f A",
             cycle, r, real'(current[26:0]) / 65536.0, rail_span_sum[r] / real'(rail_span_cycles),
             real'(wake_rail_limit[r]) / 65536.0);
  end

  // Let the rail loops settle
  clear_rail_span();
  wait_periods(settle_periods);
  for (int r = 0; r < NUM_RAILS; r++) begin
    $display("tb: cycle %0d rail %0d plant %.3f A over the last %0d periods against its %.3f A limit",
             cycle, r, rail_span_sum[r] / real'(rail_span_cycles), settle_periods,
             real'(wake_rail_limit[r]) / 65536.0);
  end

  // Wake every core at once and measure each rail over the periods that follow
  rail_trace_watch = 1'b1;
  wake_every_core(3 * PERIOD_CYCLES, wake);
  while (cycle < wake + MASS_WAKE_PERIODS * PERIOD_CYCLES + PERIOD_CYCLES) @(negedge clk);
  wake_measuring = 1'b0;
  rail_trace_watch = 1'b0;
  $display("rail_period: %0d periods traced", rail_trace_lines);
  if (rail_trace_lines == 0) report_error("wake_rail: no period traced");

  // Print every rail's period averages, its peak above the limit and its settling.
  // The plant power over the regulator output is the current that the limit
  // bounds, and the current drawn at the decoupling node is printed beside it.
  // The periods to within 1 % are printed and not checked, because one rail
  // lift costs about a tenth of a rail's power.
  for (int r = 0; r < NUM_RAILS; r++) begin
    limit = real'(wake_rail_limit[r]) / 65536.0;
    peak = 0.0;
    peak_period = 0;
    settled_at = -1;
    node_share = 0.0;
    final_average = 0.0;
    for (int p = 0; p < int'(MASS_WAKE_PERIODS); p++) begin
      average = wake_set_sum[r][p] / real'(PERIOD_CYCLES);
      node_average = wake_node_sum[r][p] / real'(PERIOD_CYCLES);
      if (average > 0.0) node_share += node_average / average - 1.0;
      if (p >= int'(MASS_WAKE_PERIODS) - 4) final_average += average / 4.0;
      $display("wake_rail: rail %0d period %0d after the wake, current %.3f A, %.2f %% of the limit, node current %.3f A",
               r, p, average, 100.0 * average / limit, node_average);
      if (p == 0 || average > peak) begin
        peak = average;
        peak_period = p;
      end
      if (average > (1.0 + WAKE_BAND_PERCENT / 100.0) * limit ||
          average < (1.0 - WAKE_BAND_PERCENT / 100.0) * limit) begin
        settled_at = -1;
      end else if (settled_at < 0) begin
        settled_at = p;
      end
    end
    over = 100.0 * (peak - limit) / limit;
    $display(
        "wake_rail: rail %0d limit %.3f A, highest period average %.3f A in period %0d, %.2f %% above the limit, %s, final %.2f %%, node current %.2f %% higher",
        r, limit, peak, peak_period, over,
        (settled_at < 0) ? "not within 1 % after 50 periods" :
        $sformatf("within 1 %% in %0d periods", settled_at + 1),
        100.0 * (final_average - limit) / limit, 100.0 * node_share / real'(MASS_WAKE_PERIODS));

    // Require every period within 3 % above the limit
    if (over > WAKE_OVER_PERCENT) begin
      report_error($sformatf("wake_rail: rail %0d peaks at %.3f A in period %0d, %.2f %% above its %.3f A limit",
                             r, peak, peak_period, over, limit));
    end
  end
endtask

// Mass wake with the package held by its cap and every rail limit at its top
task automatic test_wake_pkg();
  logic [31:0] power;
  int unsigned count;
  string load;
  string label;
  longint unsigned wake;
  longint unsigned cap_code;
  real cap_watts;
  real average;
  real peak;
  int unsigned peak_period;
  int unsigned limit_windows;
  int unsigned settle_periods;
  int unsigned periods;

  wake_options(count, load);
  label = $sformatf("wake_pkg under the %s policy, pol_count %0d, %s load", policy_name(test_policy),
                    count, load);
  $display("tb: %s", label);
  wake_bring_up(count, load);

  // Cap the package at 60 % of its estimate once power is steady
  limit_windows = 24;
  void'($value$plusargs("limit_windows=%d", limit_windows));
  settle_periods = 30;
  void'($value$plusargs("settle_periods=%d", settle_periods));
  wait_windows(limit_windows);
  u_apb.read(REG_PKG_POWER, power);
  cap_code = longint'(real'(power[29:0]) * WAKE_RAIL_SHARE);
  cap_watts = real'(cap_code) / 65536.0;
  $display("tb: cycle %0d PKG_POWER %.2f W, plant %.2f W over the last 4 periods", cycle,
           real'(power[29:0]) / 65536.0, recent_watts(4));
  trace_watch = 1'b1;
  u_apb.write(REG_CAP_PKG_LIMIT, 32'(cap_code));
  pkg_cap_watts = cap_watts;
  $display("tb: cycle %0d package cap %.2f W", cycle, cap_watts);

  // Let the package loop settle
  wait_periods(settle_periods);
  $display("tb: cycle %0d package power %.2f W over the last 4 periods, %.2f %% from the cap", cycle,
           recent_watts(4), 100.0 * (recent_watts(4) - cap_watts) / cap_watts);

  // Wake every core at once and measure the package over the periods that follow
  periods = (NUM_CORES > 16) ? 60 : 50;
  wake_every_core(3 * PERIOD_CYCLES, wake);
  while (cycle < wake + longint'(periods) * PERIOD_CYCLES) @(negedge clk);
  wake_measuring = 1'b0;
  peak = 0.0;
  peak_period = 0;
  for (int p = 0; p < int'(periods); p++) begin
    average = average_power(wake + longint'(p) * PERIOD_CYCLES, PERIOD_CYCLES);
    $display("wake_pkg: period %0d from cycle %0d, package power %.2f W, %.2f %% of the cap", p,
             wake + longint'(p) * PERIOD_CYCLES, average, 100.0 * average / cap_watts);
    if (p == 0 || average > peak) begin
      peak = average;
      peak_period = p;
    end
  end
  $display("wake_pkg: cap %.2f W, highest period average %.2f W in period %0d, %.2f %% above the cap",
           cap_watts, peak, peak_period, 100.0 * (peak - cap_watts) / cap_watts);

  // At most 3 % over the cap, and within 1 % from period 40 on
  measure_step(cap_watts, 0.0, wake, periods, label);
  trace_watch = 1'b0;
  $display("period: %0d periods traced, %0d grants off the testbench controller", trace_periods,
           trace_mismatches);
  if (trace_periods == 0) report_error("wake_pkg: no period traced");
endtask

// Run a wake test by name
task automatic run_wake_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "wake_rail": test_wake_rail();
    "wake_pkg": test_wake_pkg();
    "wake_therm": test_wake_therm();
    default: known = 1'b0;
  endcase
endtask
