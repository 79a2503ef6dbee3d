// Mass-wake tests of the thermal limit

// Share of the hottest core's steady rise above ambient kept under the limit
localparam real WAKE_THERM_SHARE = 0.75;

// Periods before the gating over which a core's flags are counted
localparam int unsigned WAKE_THERM_BOUND_PERIODS = 20;

// Thermal gains and limit as written
int unsigned wake_therm_ki;
int unsigned wake_therm_kp;
int unsigned wake_therm_limit;
longint unsigned wake_core_max;

// Plant core power summed over a span
real core_span_sum[NUM_CORES];
longint unsigned core_span_cycles;

// Periods in which each core's thermal budget held it below its ceiling, with
// neither the saturated nor the moves flag set
bit therm_bound_counting;
int unsigned therm_bound_periods[NUM_CORES];
int unsigned therm_counted_periods;

// Inputs of each period as latched at its start, and its thermal results
bit therm_trace_watch;
bit therm_trace_open;
longint unsigned therm_trace_start;
bit therm_in_moves[NUM_CORES];
bit therm_in_saturated[NUM_CORES];
bit therm_in_floored[NUM_CORES];
longint unsigned therm_in_priced[NUM_CORES];
int unsigned therm_in_temp[NUM_CORES];
real therm_in_celsius[NUM_CORES];
int unsigned therm_in_level[NUM_CORES];
int unsigned therm_in_reason[NUM_CORES];

// Per-period record from the wake on
int unsigned therm_periods;
bit therm_rec_moves[NUM_CORES][MASS_WAKE_PERIODS];
bit therm_rec_saturated[NUM_CORES][MASS_WAKE_PERIODS];
bit therm_rec_floored[NUM_CORES][MASS_WAKE_PERIODS];
longint unsigned therm_rec_priced[NUM_CORES][MASS_WAKE_PERIODS];
longint unsigned therm_rec_budget[NUM_CORES][MASS_WAKE_PERIODS];
longint unsigned therm_rec_integ[NUM_CORES][MASS_WAKE_PERIODS];
int unsigned therm_rec_temp[NUM_CORES][MASS_WAKE_PERIODS];
real therm_rec_celsius[NUM_CORES][MASS_WAKE_PERIODS];
int unsigned therm_rec_level[NUM_CORES][MASS_WAKE_PERIODS];
int unsigned therm_rec_reason[NUM_CORES][MASS_WAKE_PERIODS];

initial begin
  wake_therm_ki = 0;
  wake_therm_kp = 0;
  wake_therm_limit = 1023;
  wake_core_max = 0;
  core_span_cycles = 0;
  therm_bound_counting = 1'b0;
  therm_counted_periods = 0;
  therm_trace_watch = 1'b0;
  therm_trace_open = 1'b0;
  therm_periods = 0;
  for (int c = 0; c < core_count; c++) begin
    core_span_sum[c] = 0.0;
    therm_bound_periods[c] = 0;
  end
end

// Follow the plant power, the reasons and each period of the thermal controllers
always @(posedge clk) begin
  longint unsigned index;
  for (int c = 0; c < core_count; c++) core_span_sum[c] += u_plant.core_power[c];
  core_span_cycles++;

  // Latch what the period starting here uses
  if (rst_n && u_dut.status.period_tick) begin
    therm_trace_open = 1'b1;
    therm_trace_start = cycle;
    for (int c = 0; c < core_count; c++) begin
      therm_in_moves[c] = u_dut.budget.thermal_moves_used[c];
      therm_in_saturated[c] = u_dut.budget.thermal_saturated[c];
      therm_in_floored[c] = u_dut.budget.thermal_floored[c];
      therm_in_priced[c] = longint'(u_dut.budget.thermal_priced[c]);
      therm_in_temp[c] = filter_state[c] >> TEMP_FILT_FRAC;
      therm_in_celsius[c] = u_plant.core_celsius[c];
      therm_in_level[c] = u_dut.target.level[c];
      therm_in_reason[c] = u_dut.target.reason[c];
      if (therm_bound_counting && !therm_in_saturated[c] && !therm_in_moves[c] &&
          therm_in_level[c] < NUM_LEVELS - 1) begin
        therm_bound_periods[c]++;
      end
    end
    if (therm_bound_counting) therm_counted_periods++;
  end

  // Record the period's results against its inputs
  if (rst_n && u_dut.budget.valid && therm_trace_open && therm_trace_watch &&
      therm_trace_start >= wake_first) begin
    index = (therm_trace_start - wake_first) / PERIOD_CYCLES;
    if (index < MASS_WAKE_PERIODS) begin
      for (int c = 0; c < core_count; c++) begin
        therm_rec_moves[c][index] = therm_in_moves[c];
        therm_rec_saturated[c][index] = therm_in_saturated[c];
        therm_rec_floored[c][index] = therm_in_floored[c];
        therm_rec_priced[c][index] = therm_in_priced[c];
        therm_rec_budget[c][index] = longint'(u_dut.budget.thermal_budget[c]);
        therm_rec_integ[c][index] = longint'(u_dut.u_capping.integ_q[1+NUM_RAILS+c]);
        therm_rec_temp[c][index] = therm_in_temp[c];
        therm_rec_celsius[c][index] = therm_in_celsius[c];
        therm_rec_level[c][index] = therm_in_level[c];
        therm_rec_reason[c][index] = therm_in_reason[c];
      end
      if (index + 1 > therm_periods) therm_periods = int'(index) + 1;
    end
  end
  if (!rst_n || !loop_running) therm_trace_open = 1'b0;
end

// Thermal proportional term and integration step of an error, 2^-16 W
function automatic longint signed therm_term(int unsigned gain, int unsigned temp);
  return (longint'(gain) * (longint'(wake_therm_limit) - longint'(temp))) <<< 6;
endfunction

function automatic real therm_watts(longint signed code);
  return real'(code) / 65536.0;
endfunction

// Mass wake with the heaviest cores held by the thermal limit
task automatic test_wake_therm();
  logic [31:0] data;
  logic [31:0] gain;
  int unsigned count;
  string load;
  longint unsigned wake;
  int unsigned limit_windows;
  int unsigned settle_periods;
  int unsigned gated_periods;
  real steady_c[NUM_CORES];
  real hottest_c;
  bit bound[NUM_CORES];
  int unsigned bound_count;
  longint signed level_price;
  longint signed excess;
  longint signed allowance;
  longint signed worst_excess;
  longint signed worst_allowance;
  int unsigned worst_period;
  longint signed shadow;
  longint signed shadow_excess;
  longint signed step;
  longint signed p;
  longint signed model;
  longint signed difference;
  int unsigned mismatches;
  int unsigned compared;
  int unsigned failures;
  real peak_c;
  int unsigned peak_period;

  wake_options(count, load);
  $display("tb: wake_therm under the %s policy, pol_count %0d, %s load", policy_name(test_policy),
           count, load);
  wake_bring_up(count, load);

  // Set the thermal gains and lift every rail limit
  gain = WAKE_SCOPE_GAIN;
  void'($value$plusargs("therm_gain=%h", gain));
  wake_therm_ki = gain[31:16];
  wake_therm_kp = gain[15:0];
  u_apb.write(REG_CAP_THERM_GAIN, gain);
  for (int r = 0; r < NUM_RAILS; r++) u_apb.write(REG_CAP_RAIL_LIMIT + 16'(4 * r), 32'h07FF_FFFF);
  u_apb.read(REG_CAP_CORE_MAX, data);
  wake_core_max = longint'(data[23:0]);
  $display("tb: cycle %0d thermal gains ki 0x%04h kp 0x%04h, rail limits at their top, core max %.3f W",
           cycle, wake_therm_ki, wake_therm_kp, therm_watts(wake_core_max));

  // Hold the load until power is steady, then start every die at the
  // temperature its power settles to, because the dies take hundreds of
  // periods to heat
  limit_windows = 24;
  void'($value$plusargs("limit_windows=%d", limit_windows));
  if (limit_windows < 4) report_error($sformatf("+limit_windows=%0d is below 4", limit_windows));
  settle_periods = 80;
  void'($value$plusargs("settle_periods=%d", settle_periods));
  if (settle_periods < WAKE_THERM_BOUND_PERIODS) begin
    report_error($sformatf("+settle_periods=%0d is below %0d", settle_periods,
                           WAKE_THERM_BOUND_PERIODS));
  end
  gated_periods = 3;
  void'($value$plusargs("gated_periods=%d", gated_periods));
  wait_windows(limit_windows - 4);
  for (int c = 0; c < core_count; c++) core_span_sum[c] = 0.0;
  core_span_cycles = 0;
  wait_windows(4);
  hottest_c = AMBIENT_C;
  for (int c = 0; c < core_count; c++) begin
    steady_c[c] = AMBIENT_C + THERMAL_RES_C_PER_W * core_span_sum[c] / real'(core_span_cycles);
    if (steady_c[c] > hottest_c) hottest_c = steady_c[c];
    u_plant.core_celsius[c] = steady_c[c];
  end
  wake_therm_limit = temp_c_to_code(AMBIENT_C + WAKE_THERM_SHARE * (hottest_c - AMBIENT_C));
  u_apb.write(REG_CAP_THERM_LIMIT, wake_therm_limit);
  $display("tb: cycle %0d steady package power %.2f W, hottest die %.2f C, thermal limit code %0d (%.2f C)",
           cycle, recent_watts(4), hottest_c, wake_therm_limit, temp_code_to_c(wake_therm_limit));

  // Let the thermal loops settle and count the periods each core is bound
  wait_periods(settle_periods - WAKE_THERM_BOUND_PERIODS);
  therm_bound_counting = 1'b1;
  wait_periods(WAKE_THERM_BOUND_PERIODS);
  therm_bound_counting = 1'b0;
  bound_count = 0;
  for (int c = 0; c < core_count; c++) begin
    bound[c] = 2 * therm_bound_periods[c] >= therm_counted_periods;
    if (bound[c]) bound_count++;
    $display("tb: cycle %0d core %0d die %.2f C, sensor code %0d, level %0d, thermal budget %.3f W, priced %.3f W, thermal budget binding in %0d of %0d periods%s",
             cycle, c, u_plant.core_celsius[c], filter_state[c] >> TEMP_FILT_FRAC,
             u_dut.target.level[c], therm_watts(longint'(u_dut.budget.thermal_budget[c])),
             therm_watts(longint'(u_dut.budget.thermal_priced[c])), therm_bound_periods[c],
             therm_counted_periods, bound[c] ? ", bound" : "");
  end
  $display("tb: %0d of %0d cores bound by the thermal limit before the gating", bound_count,
           core_count);
  if (bound_count == 0) report_error("wake_therm: no core is bound by the thermal limit");

  // Gate every core, wake them all at once and trace each period
  therm_periods = 0;
  therm_trace_watch = 1'b1;
  wake_every_core(longint'(gated_periods) * PERIOD_CYCLES, wake);
  while (cycle < wake + MASS_WAKE_PERIODS * PERIOD_CYCLES + PERIOD_CYCLES) @(negedge clk);
  wake_measuring = 1'b0;
  therm_trace_watch = 1'b0;
  $display("therm_period: %0d periods traced", therm_periods);
  if (therm_periods < MASS_WAKE_PERIODS - 1) begin
    report_error($sformatf("wake_therm: only %0d of %0d periods traced", therm_periods,
                           MASS_WAKE_PERIODS));
  end

  // Check every bound core's integrator against its priced sum in every
  // period. While the moves flag is set the integrator rises no further than
  // the priced sum. With the flag clear the thermal budget refused the next
  // raise or bound the core, so the integrator was below the price of the
  // next level less p before its step. Either way it ends no more than one
  // level's price, the step and -p above the priced sum. One level's price is
  // taken as the largest rise of the core's priced sum between periods, and
  // one code of sensor timing is allowed on the step and p.
  failures = 0;
  mismatches = 0;
  compared = 0;
  for (int c = 0; c < core_count; c++) begin
    if (!bound[c]) continue;
    level_price = 0;
    for (int k = 1; k < int'(therm_periods); k++) begin
      if (longint'(therm_rec_priced[c][k]) - longint'(therm_rec_priced[c][k-1]) > level_price) begin
        level_price = longint'(therm_rec_priced[c][k]) - longint'(therm_rec_priced[c][k-1]);
      end
    end
    worst_excess = -(longint'(1) <<< 40);
    worst_allowance = 0;
    worst_period = 0;
    shadow = longint'(therm_rec_integ[c][0]);
    shadow_excess = 0;
    peak_c = 0.0;
    peak_period = 0;
    for (int k = 0; k < int'(therm_periods); k++) begin
      step = therm_term(wake_therm_ki, therm_rec_temp[c][k]);
      p = therm_term(wake_therm_kp, therm_rec_temp[c][k]);
      excess = longint'(therm_rec_integ[c][k]) - longint'(therm_rec_priced[c][k]);
      allowance = level_price + ((step > 0) ? step : 0) + ((p < 0) ? -p : 0) +
          (longint'(wake_therm_ki + wake_therm_kp) <<< 6);
      $display(
          "therm_period: core %0d period %0d level %0d reason %0d die %.2f C sensor code %0d limit %0d budget %.3f W integrator %.3f W priced %.3f W excess %.3f W allowance %.3f W saturated %0d floored %0d moves used %0d",
          c, k, therm_rec_level[c][k], therm_rec_reason[c][k], therm_rec_celsius[c][k],
          therm_rec_temp[c][k], wake_therm_limit, therm_watts(therm_rec_budget[c][k]),
          therm_watts(therm_rec_integ[c][k]), therm_watts(therm_rec_priced[c][k]),
          therm_watts(excess), therm_watts(allowance), therm_rec_saturated[c][k],
          therm_rec_floored[c][k], therm_rec_moves[c][k]);
      if (excess - allowance > worst_excess - worst_allowance) begin
        worst_excess = excess;
        worst_allowance = allowance;
        worst_period = k;
      end
      if (therm_rec_celsius[c][k] > peak_c) begin
        peak_c = therm_rec_celsius[c][k];
        peak_period = k;
      end

      // Compare the budget with p plus the integrator, as a check of the trace
      model = p + longint'(therm_rec_integ[c][k]);
      if (model < 0) model = 0;
      if (model > longint'(wake_core_max)) model = longint'(wake_core_max);
      difference = longint'(therm_rec_budget[c][k]) - model;
      if (difference < 0) difference = -difference;
      compared++;
      if (difference > (longint'(wake_therm_kp) <<< 6) + 1) mismatches++;

      // Follow the same inputs by the rule without the moves bound
      if (k > 0) begin
        if (therm_rec_saturated[c][k] && step >= 0) begin
          shadow = longint'(therm_rec_priced[c][k]);
        end else if (!(step < 0 && therm_rec_floored[c][k])) begin
          shadow += step;
        end
        if (shadow < 0) shadow = 0;
        if (shadow > longint'(wake_core_max)) shadow = longint'(wake_core_max);
        if (shadow - longint'(therm_rec_priced[c][k]) > shadow_excess) begin
          shadow_excess = shadow - longint'(therm_rec_priced[c][k]);
        end
      end
    end
    $display(
        "wake_therm: core %0d level price %.3f W, integrator at most %.3f W above its priced sum in period %0d against %.3f W allowed, die peak %.2f C in period %0d against the %.2f C limit, %.3f W above it without the moves bound",
        c, therm_watts(level_price), therm_watts(worst_excess), worst_period,
        therm_watts(worst_allowance), peak_c, peak_period, temp_code_to_c(wake_therm_limit),
        therm_watts(shadow_excess));
    if (worst_excess > worst_allowance) begin
      failures++;
      report_error($sformatf(
          "wake_therm: core %0d integrator %.3f W above its priced sum in period %0d, %.3f W allowed",
          c, therm_watts(worst_excess), worst_period, therm_watts(worst_allowance)));
    end
  end
  $display("wake_therm: %0d of %0d bound cores above the allowance, %0d of %0d periods whose budget is not p plus the integrator",
           failures, bound_count, mismatches, compared);
  if (compared == 0 || mismatches * 10 > compared) begin
    report_error($sformatf("wake_therm: %0d of %0d budgets differ from p plus the integrator",
                           mismatches, compared));
  end
endtask
