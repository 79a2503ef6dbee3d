// Capping loop unit testbench

module msk_cap_tb
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter string BUILD_NAME = "large"
);

  localparam int NUM_SCOPES = 1 + NUM_RAILS + NUM_CORES;
  localparam int LATENCY = NUM_SCOPES + 10;
  localparam int TRIM_VISIBLE = $clog2(NUM_RAILS) + 5;
  localparam int PERIOD = 450;
  localparam longint WATT = 65536;
  localparam int MAX_CYCLES = 400_000;
  localparam int RANDOM_ROUNDS = 640;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(8)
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

  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  msk_railstate_if #(.NUM_RAILS(NUM_RAILS)) rail ();

  msk_capping_loop #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .temp(temp),
      .budget(budget),
      .rail(rail),
      .status(status)
  );

  // Reference model state
  longint model_integ[NUM_SCOPES];
  bit model_high[NUM_SCOPES];
  bit model_low[NUM_SCOPES];
  longint pend_integ[NUM_SCOPES];
  bit pend_high[NUM_SCOPES];
  bit pend_low[NUM_SCOPES];
  longint expect_out[NUM_SCOPES];
  bit model_fresh = 1'b1;
  bit model_pred_seen = 1'b0;

  // Timing tracker
  longint cycle = 0;
  longint next_start = -1;
  longint due = -1;
  bit prev_en = 1'b0;
  bit stable = 1'b0;
  longint held_out[NUM_SCOPES];

  // Package trim: the stimulus sets model_trim (and a model grant) for the
  // period that starts next
  longint model_trim = 0;
  longint model_grant = 0;
  bit model_grant_known = 1'b0;
  longint trim_expected = 0;
  longint trim_pending = 0;
  longint trim_switch = -1;
  longint due_grant = 0;
  bit due_grant_known = 1'b0;
  int trims_checked = 0;
  int grants_checked = 0;

  int branch_count[18];
  int errors = 0;
  int periods_checked = 0;
  int ticks_seen = 0;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic longint clamp(longint value, longint top);
    if (value < 0) return 0;
    if (value > top) return top;
    return value;
  endfunction

  function automatic longint dut_out(int s);
    if (s == 0) return longint'(budget.pkg_grant);
    if (s < 1 + NUM_RAILS) return longint'(budget.rail_budget[s-1]);
    return longint'(budget.thermal_budget[s-1-NUM_RAILS]);
  endfunction

  // Evaluate every scope from the inputs of the start cycle
  function automatic void model_period(bit use_pred);
    for (int s = 0; s < NUM_SCOPES; s++) begin
      longint limit, meas, delta, kp, ki, top, priced, bound, ceiling, e, p, raw_step, step, integ, sum;
      bit thermal, saturated, floored, moves, climb, block_up, block_down;
      thermal = 0;
      moves = 0;
      if (s == 0) begin
        limit = longint'(cfg.pkg_limit) - model_trim;
        meas = longint'(est.pkg_power);
        delta = use_pred ? longint'(budget.pkg_pred_delta) : 0;
        kp = longint'(cfg.kp_pkg);
        ki = longint'(cfg.ki_pkg);
        top = longint'(cfg.pkg_max);
        saturated = budget.pkg_saturated;
        moves = budget.pkg_moves_used;
        floored = budget.pkg_floored;
        priced = longint'(budget.pkg_priced);
      end else if (s < 1 + NUM_RAILS) begin
        limit = longint'(cfg.rail_limit[s-1]);
        meas = longint'(est.rail_current[s-1]);
        delta = use_pred ? longint'(budget.rail_pred_delta[s-1]) : 0;
        kp = longint'(cfg.kp_rail);
        ki = longint'(cfg.ki_rail);
        top = longint'(cfg.rail_max);
        saturated = budget.rail_saturated[s-1];
        moves = budget.rail_moves_used[s-1];
        floored = budget.rail_floored[s-1];
        priced = longint'(budget.rail_priced[s-1]);
      end else begin
        thermal = 1;
        limit = longint'(cfg.therm_limit);
        meas = longint'(temp.temp[s-1-NUM_RAILS]);
        delta = 0;
        kp = longint'(cfg.kp_therm);
        ki = longint'(cfg.ki_therm);
        top = longint'(cfg.core_max);
        saturated = budget.thermal_saturated[s-1-NUM_RAILS];
        moves = budget.thermal_moves_used[s-1-NUM_RAILS];
        floored = budget.thermal_floored[s-1-NUM_RAILS];
        priced = longint'(budget.thermal_priced[s-1-NUM_RAILS]);
      end
      e = limit - (meas + delta);
      if (thermal) begin
        p = kp * e * 64;
        step = ki * e * 64;
      end else begin
        p = (kp * e) >>> 8;
        step = (ki * e) >>> 8;
      end
      if (p >= 64'sh4000_0000 || p < -64'sh4000_0000) branch_count[6]++;
      if (step >= 64'sh4000_0000 || step < -64'sh4000_0000) branch_count[7]++;
      raw_step = step;
      integ = model_fresh ? top : model_integ[s];
      block_up = saturated || (!model_fresh && model_high[s]);
      block_down = floored || (!model_fresh && model_low[s]);
      if (step > 0 && block_up) begin
        step = 0;
        branch_count[0]++;
      end
      if (step < 0 && block_down) begin
        step = 0;
        branch_count[1]++;
      end
      // Ceiling of the integrator
      ceiling = top;
      climb = 0;
      bound = 0;
      if (saturated) begin
        if (priced < top) ceiling = priced;
      end else if (s == 0) begin
        climb = moves && integ < top && limit < top && e > (limit >>> 3);
        if (climb) ceiling = integ > limit ? integ : limit;
        if (moves && !climb && kp + ki != 0 && integ + step > priced && step > 0) branch_count[13]++;
      end else if (moves || (s < 1 + NUM_RAILS && kp != 0)) begin
        bound = moves ? priced : priced + (priced >>> 3);
        ceiling = integ > bound ? integ : bound;
        if (ceiling > top) ceiling = top;
        if (!moves && integ > bound && integ < top && step > 0) branch_count[15]++;
      end else if (s != 0 && kp + ki != 0 && integ <= priced + (priced >>> 3) &&
                   integ + step > priced + (priced >>> 3) && integ + step < top) begin
        branch_count[17]++;
      end
      if (kp == 0 && ki == 0) begin
        if (integ != top) branch_count[9]++;
        integ = top;
      end else if (saturated && raw_step >= 0) begin
        if (integ > ceiling && ceiling < top) branch_count[8]++;
        if (integ < ceiling) branch_count[10]++;
        integ = ceiling;
      end else begin
        if (integ + step > top) branch_count[2]++;
        if (integ + step < 0) branch_count[3]++;
        if (integ + step > ceiling && ceiling < top) begin
          if (saturated) branch_count[8]++;
          else if (climb && p > 0) branch_count[16]++;
          else if (climb) branch_count[11]++;
          else if (moves) branch_count[12]++;
          else branch_count[14]++;
        end
        integ = clamp(integ + step, ceiling);
      end
      sum = p + integ;
      if (sum > top) branch_count[4]++;
      if (sum < 0) branch_count[5]++;
      pend_integ[s] = integ;
      pend_high[s]  = sum >= top;
      pend_low[s]   = sum <= 0;
      expect_out[s] = clamp(sum, top);
    end
  endfunction

  // Check period timing, results and stability every cycle
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (!cfg.loop_en) begin
        if (status.period_tick) fail("period_tick while the loop is disabled");
        if (budget.valid) fail("valid while the loop is disabled");
        if (!prev_en && budget.pkg_trim != '0) fail("pkg_trim not 0 while the loop is disabled");
        trim_expected = 0;
        trim_switch = -1;
        next_start = -1;
        due = -1;
        stable = 0;
        model_fresh = 1;
        model_pred_seen = 0;
      end else begin
        bit expect_tick;
        if (!prev_en) next_start = cycle + 1;
        expect_tick = (cycle == next_start);
        if (status.period_tick !== expect_tick) begin
          fail($sformatf("period_tick %0b, expected %0b", status.period_tick, expect_tick));
        end
        if (cycle == trim_switch) trim_expected = trim_pending;
        if (longint'(budget.pkg_trim) != trim_expected) begin
          fail($sformatf(
               "pkg_trim %0d in cycle %0d, expected %0d", budget.pkg_trim, cycle, trim_expected));
        end
        if (budget.valid !== (cycle == due)) begin
          fail($sformatf("valid %0b in cycle %0d, expected in cycle %0d", budget.valid, cycle, due
               ));
        end
        if (cycle == due) begin
          for (int s = 0; s < NUM_SCOPES; s++) begin
            if (dut_out(s) != expect_out[s]) begin
              fail($sformatf("scope %0d result %0d, expected %0d", s, dut_out(s), expect_out[s]));
            end
            model_integ[s] = pend_integ[s];
            model_high[s] = pend_high[s];
            model_low[s] = pend_low[s];
            held_out[s] = dut_out(s);
          end
          if (due_grant_known) begin
            if (longint'(budget.pkg_grant) != due_grant)
              fail($sformatf("package grant %0d, control model %0d", budget.pkg_grant, due_grant));
            grants_checked++;
          end
          model_fresh = 0;
          stable = 1;
          periods_checked++;
        end else if (stable) begin
          for (int s = 0; s < NUM_SCOPES; s++) begin
            if (dut_out(s) != held_out[s])
              fail($sformatf("scope %0d result changed outside evaluation", s));
          end
        end
        if (expect_tick) begin
          model_period(model_pred_seen || budget.pred_valid);
          trim_pending = model_trim;
          trim_switch  = cycle + longint'(TRIM_VISIBLE);
          if (model_trim != 0) trims_checked++;
          due_grant = model_grant;
          due_grant_known = model_grant_known;
          due = cycle + longint'(LATENCY);
          next_start = cycle + longint'(PERIOD);
          stable = 0;
          ticks_seen++;
        end
        if (budget.pred_valid) model_pred_seen = 1;
      end
    end
    prev_en = rst_n && cfg.loop_en;
  end

  // Stimulus helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_valid();
    do @(posedge clk); while (budget.valid !== 1'b1);
    @(negedge clk);
  endtask

  task automatic set_defaults();
    cfg.loop_en = 0;
    cfg.policy = POLICY_EQUAL;
    cfg.pol_gain = '0;
    cfg.pol_guard = '0;
    rail.valid = '0;
    rail.voltage = '0;
    rail.droop = '0;
    rail.margin = '0;
    rail.apply_pending = 1'b0;
    set_limits(100, 20, 460);
    cfg.kp_pkg = 16'd128;
    cfg.ki_pkg = 16'd64;
    cfg.kp_rail = 16'd128;
    cfg.ki_rail = 16'd64;
    cfg.kp_therm = 16'd256;
    cfg.ki_therm = 16'd64;
    cfg.pkg_max = budget_t'(200 * WATT);
    cfg.rail_max = budget_t'(40 * WATT);
    cfg.core_max = power_t'(8 * WATT);
    est.pkg_power = pkg_power_t'(80 * WATT);
    for (int r = 0; r < NUM_RAILS; r++)
      est.rail_current[r] = rail_current_t'(15 * WATT + longint'(r) * 1000);
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(400 + c);
    budget.pkg_floored = 0;
    budget.pkg_saturated = 0;
    budget.pkg_moves_used = 0;
    budget.rail_moves_used = '0;
    budget.thermal_moves_used = '0;
    budget.rail_floored = '0;
    budget.rail_saturated = '0;
    budget.thermal_floored = '0;
    budget.thermal_saturated = '0;
    budget.pkg_priced = '0;
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_priced[r] = '0;
    for (int c = 0; c < NUM_CORES; c++) budget.thermal_priced[c] = '0;
    budget.pred_valid = 0;
    budget.pkg_pred_delta = '0;
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_pred_delta[r] = '0;
  endtask

  // Package plant: power moves halfway to the grant each period, not below a floor
  longint plant_floor = 0;

  task automatic plant_step();
    longint power;
    power = longint'(est.pkg_power);
    power = power + (longint'(budget.pkg_grant) - power) / 2;
    if (power < plant_floor) power = plant_floor;
    est.pkg_power = pkg_power_t'(power);
    budget.pkg_floored = longint'(budget.pkg_grant) < plant_floor;
  endtask

  task automatic run_plant(int periods);
    for (int k = 0; k < periods; k++) begin
      wait_valid();
      plant_step();
    end
  endtask

  function automatic void check_near(string what, longint value, longint target, longint tolerance);
    longint diff;
    diff = value - target;
    if (diff < 0) diff = -diff;
    if (diff > tolerance)
      fail($sformatf("%s: %0d, expected %0d within %0d", what, value, target, tolerance));
  endfunction

  // Tests
  task automatic test_period();
    $display("period: enable and count three periods");
    cfg.loop_en = 1;
    repeat (3) wait_valid();
    $display("period: disable during an evaluation");
    wait_cycles(PERIOD - LATENCY + 5);
    cfg.loop_en = 0;
    wait_cycles(LATENCY + 20);
    $display("period: re-enable after a short gap");
    cfg.loop_en = 1;
    wait_cycles(3);
    cfg.loop_en = 0;
    wait_cycles(1);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    $display("period: disable in the cycle of the last result");
    wait_cycles(PERIOD - 1);
    wait_cycles(LATENCY - 1);
    cfg.loop_en = 0;
    wait_cycles(5);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    if (ticks_seen < 9) fail($sformatf("only %0d period starts seen", ticks_seen));
  endtask

  task automatic test_step();
    $display("step: package limit 100 W");
    cfg.loop_en = 1;
    run_plant(40);
    check_near("package power at 100 W", longint'(est.pkg_power), 100 * WATT, WATT);
    $display("step: package limit 60 W, rail and thermal limits lowered");
    set_limits(60, 12, 380);
    run_plant(40);
    check_near("package power at 60 W", longint'(est.pkg_power), 60 * WATT, 3 * WATT / 5);
    $display("step: package limit 120 W");
    cfg.pkg_limit   = budget_t'(120 * WATT);
    cfg.therm_limit = temp_t'(500);
    run_plant(40);
    check_near("package power at 120 W", longint'(est.pkg_power), 120 * WATT, 6 * WATT / 5);
  endtask

  task automatic test_windup_high();
    longint held_grant;
    $display("windup high: limit far above the measurement");
    cfg.pkg_limit = budget_t'(190 * WATT);
    est.pkg_power = pkg_power_t'(50 * WATT);
    cfg.kp_pkg = 16'd512;
    cfg.loop_en = 1;
    repeat (10) wait_valid();
    if (longint'(budget.pkg_grant) != 200 * WATT) fail("package grant not at max");
    $display("windup high: limit drops below the measurement");
    cfg.pkg_limit = budget_t'(40 * WATT);
    wait_valid();
    wait_valid();
    if (longint'(budget.pkg_grant) >= 200 * WATT) fail("package grant still at max after the drop");
    $display("windup high: saturated flag holds the integrator with kp = 0");
    cfg.kp_pkg = 16'd0;
    cfg.pkg_limit = budget_t'(100 * WATT);
    budget.pkg_saturated = 1;
    budget.pkg_priced = budget_t'(200 * WATT);
    wait_valid();
    wait_valid();
    held_grant = longint'(budget.pkg_grant);
    repeat (5) wait_valid();
    if (longint'(budget.pkg_grant) != held_grant) fail("integrator moved up while saturated");
    $display("windup high: saturated flag does not hold a decrease");
    cfg.pkg_limit = budget_t'(10 * WATT);
    wait_valid();
    wait_valid();
    if (longint'(budget.pkg_grant) >= held_grant)
      fail("integrator held a decrease while saturated");
  endtask

  task automatic test_windup_priced();
    longint priced;
    $display("windup priced: package, rail 0 and core 0 wound up to max");
    cfg.kp_pkg = 16'd0;
    cfg.kp_rail = 16'd0;
    cfg.kp_therm = 16'd0;
    cfg.pkg_limit = budget_t'(190 * WATT);
    est.pkg_power = pkg_power_t'(50 * WATT);
    cfg.loop_en = 1;
    repeat (4) wait_valid();
    if (longint'(budget.pkg_grant) != 200 * WATT) fail("package grant not at max");
    $display("windup priced: saturated at a priced sum of 60 W, rail 0 at 12 W, core 0 at 3 W");
    priced = 60 * WATT;
    budget.pkg_saturated = 1;
    budget.pkg_priced = budget_t'(priced);
    budget.rail_saturated[0] = 1;
    budget.rail_priced[0] = budget_t'(12 * WATT);
    budget.thermal_saturated[0] = 1;
    budget.thermal_priced[0] = power_t'(3 * WATT);
    repeat (2) wait_valid();
    if (longint'(budget.pkg_grant) != priced)
      fail($sformatf(
           "package grant %0d while saturated, expected the priced sum %0d",
           longint'(budget.pkg_grant),
           priced
           ));
    if (longint'(budget.rail_budget[0]) != 12 * WATT) fail("rail 0 budget not at its priced sum");
    if (longint'(budget.thermal_budget[0]) != 3 * WATT) fail("core 0 budget not at its price");
    $display("windup priced: a higher priced sum lifts the held integrator to it");
    priced = 90 * WATT;
    budget.pkg_priced = budget_t'(priced);
    repeat (2) wait_valid();
    if (longint'(budget.pkg_grant) != priced) fail("integrator did not follow the priced sum up");
    $display("windup priced: saturation ends, the integrator rises again");
    budget.pkg_saturated = 0;
    repeat (2) wait_valid();
    if (longint'(budget.pkg_grant) <= priced) fail("integrator did not rise after saturation");
  endtask

  // Scopes checked by name: the package, rail 0 and core 0
  localparam int RAIL_SCOPE = 1;
  localparam int CORE_SCOPE = 1 + NUM_RAILS;

  function automatic longint scope_max(int s);
    if (s == 0) return longint'(cfg.pkg_max);
    if (s < 1 + NUM_RAILS) return longint'(cfg.rail_max);
    return longint'(cfg.core_max);
  endfunction

  function automatic void check_scope(string what, int s, longint expected);
    if (dut_out(s) != expected)
      fail($sformatf("%s: scope %0d result %0d, expected %0d", what, s, dut_out(s), expected));
  endfunction

  function automatic void check_all_at_max(string what);
    for (int s = 0; s < NUM_SCOPES; s++) check_scope(what, s, scope_max(s));
  endfunction

  task automatic set_saturated(bit flag);
    budget.pkg_saturated = flag;
    budget.rail_saturated = flag ? '1 : '0;
    budget.thermal_saturated = flag ? '1 : '0;
  endtask

  task automatic set_priced(longint package_sum, longint rail_sum, longint core_sum);
    budget.pkg_priced = budget_t'(package_sum);
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_priced[r] = budget_t'(rail_sum);
    for (int c = 0; c < NUM_CORES; c++) budget.thermal_priced[c] = power_t'(core_sum);
  endtask

  task automatic test_zero_gain();
    $display("zero gains: every scope saturated with a priced sum of 0");
    cfg.kp_pkg = '0;
    cfg.ki_pkg = '0;
    cfg.kp_rail = '0;
    cfg.ki_rail = '0;
    cfg.kp_therm = '0;
    cfg.ki_therm = '0;
    set_saturated(1);
    set_priced(0, 0, 0);
    cfg.loop_en = 1;
    repeat (3) wait_valid();
    check_all_at_max("saturated at a priced sum of 0");

    $display("zero gains: priced sums rise while saturated");
    set_priced(60 * WATT, 12 * WATT, 3 * WATT);
    repeat (2) wait_valid();
    check_all_at_max("saturated at a raised priced sum");

    $display("zero gains: saturation ends");
    set_saturated(0);
    repeat (2) wait_valid();
    check_all_at_max("after saturation");

    $display("zero gains: every limit below its measurement");
    cfg.pkg_limit = budget_t'(10 * WATT);
    for (int r = 0; r < NUM_RAILS; r++) cfg.rail_limit[r] = rail_current_t'(WATT);
    cfg.therm_limit = temp_t'(300);
    repeat (2) wait_valid();
    check_all_at_max("limits below the measurements");

    $display("zero gains: every max lowered, then raised again");
    cfg.pkg_max = budget_t'(50 * WATT);
    cfg.rail_max = budget_t'(5 * WATT);
    cfg.core_max = power_t'(WATT);
    wait_valid();
    check_all_at_max("max lowered");
    cfg.pkg_max = budget_t'(200 * WATT);
    cfg.rail_max = budget_t'(40 * WATT);
    cfg.core_max = power_t'(8 * WATT);
    wait_valid();
    check_all_at_max("max raised");
  endtask

  // One period per wait: inputs change after a valid and are latched at the next start
  task automatic test_windup_release();
    longint pkg_step, rail_step, core_step;
    longint pkg_priced, rail_priced, core_priced;
    $display("windup release: kp = 0, saturated with a priced sum of 0");
    cfg.kp_pkg = '0;
    cfg.kp_rail = '0;
    cfg.kp_therm = '0;
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(400);
    pkg_step = (longint'(cfg.ki_pkg) * (longint'(cfg.pkg_limit) - longint'(est.pkg_power))) >>> 8;
    rail_step = (longint'(cfg.ki_rail) *
                 (longint'(cfg.rail_limit[0]) - longint'(est.rail_current[0]))) >>> 8;
    core_step = longint'(cfg.ki_therm) * (longint'(cfg.therm_limit) - 400) * 64;
    pkg_priced = 30 * WATT;
    rail_priced = 6 * WATT;
    core_priced = 2 * WATT;
    set_saturated(1);
    set_priced(0, 0, 0);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    check_scope("saturated at 0", 0, 0);
    check_scope("saturated at 0", RAIL_SCOPE, 0);
    check_scope("saturated at 0", CORE_SCOPE, 0);

    $display("windup release: saturated at low priced sums");
    set_priced(pkg_priced, rail_priced, core_priced);
    wait_valid();
    check_scope("saturated at a low priced sum", 0, pkg_priced);
    check_scope("saturated at a low priced sum", RAIL_SCOPE, rail_priced);
    check_scope("saturated at a low priced sum", CORE_SCOPE, core_priced);

    $display("windup release: saturation ends, each scope integrates up from its priced sum");
    set_saturated(0);
    for (int k = 1; k <= 2; k++) begin
      wait_valid();
      check_scope("released", 0, clamp(pkg_priced + k * pkg_step, scope_max(0)));
      check_scope("released", RAIL_SCOPE, clamp(rail_priced + k * rail_step, scope_max(RAIL_SCOPE)));
      check_scope("released", CORE_SCOPE, clamp(core_priced + k * core_step, scope_max(CORE_SCOPE)));
    end
  endtask

  task automatic test_windup_follow();
    longint pkg_prop, rail_prop, core_prop;
    longint priced_list[3][3];
    $display("windup follow: nonzero gains, saturated with a priced sum of 0");
    cfg.kp_pkg = 16'd32;
    cfg.ki_pkg = 16'd64;
    cfg.kp_rail = 16'd64;
    cfg.ki_rail = 16'd128;
    cfg.kp_therm = 16'd64;
    cfg.ki_therm = 16'd128;
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(400);
    pkg_prop = (longint'(cfg.kp_pkg) * (longint'(cfg.pkg_limit) - longint'(est.pkg_power))) >>> 8;
    rail_prop = (longint'(cfg.kp_rail) *
                 (longint'(cfg.rail_limit[0]) - longint'(est.rail_current[0]))) >>> 8;
    core_prop = longint'(cfg.kp_therm) * (longint'(cfg.therm_limit) - 400) * 64;
    set_saturated(1);
    set_priced(0, 0, 0);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    check_scope("saturated at 0", 0, pkg_prop);
    check_scope("saturated at 0", RAIL_SCOPE, rail_prop);
    check_scope("saturated at 0", CORE_SCOPE, core_prop);

    // Priced sums up, further up, then down, all while saturated
    priced_list = '{
        '{60 * WATT, 12 * WATT, 3 * WATT},
        '{90 * WATT, 20 * WATT, 4 * WATT},
        '{40 * WATT, 8 * WATT, WATT}
    };
    foreach (priced_list[k]) begin
      $display("windup follow: priced sums %0d, %0d and %0d codes while saturated", priced_list[k][0],
               priced_list[k][1], priced_list[k][2]);
      set_priced(priced_list[k][0], priced_list[k][1], priced_list[k][2]);
      wait_valid();
      check_scope("following the priced sum", 0, clamp(pkg_prop + priced_list[k][0], scope_max(0)));
      check_scope("following the priced sum", RAIL_SCOPE,
                  clamp(rail_prop + priced_list[k][1], scope_max(RAIL_SCOPE)));
      check_scope("following the priced sum", CORE_SCOPE,
                  clamp(core_prop + priced_list[k][2], scope_max(CORE_SCOPE)));
    end
  endtask

  task automatic test_windup_kp_only();
    longint pkg_prop, rail_prop, core_prop;
    longint pkg_priced, rail_priced, core_priced;
    $display("kp only: ki = 0, saturated at low priced sums");
    cfg.kp_pkg = 16'd32;
    cfg.ki_pkg = '0;
    cfg.kp_rail = 16'd64;
    cfg.ki_rail = '0;
    cfg.kp_therm = 16'd4;
    cfg.ki_therm = '0;
    est.pkg_power = pkg_power_t'(12 * WATT);
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(400);
    pkg_prop = (longint'(cfg.kp_pkg) * (longint'(cfg.pkg_limit) - longint'(est.pkg_power))) >>> 8;
    rail_prop = (longint'(cfg.kp_rail) *
                 (longint'(cfg.rail_limit[0]) - longint'(est.rail_current[0]))) >>> 8;
    core_prop = longint'(cfg.kp_therm) * (longint'(cfg.therm_limit) - 400) * 64;
    pkg_priced = 12 * WATT;
    rail_priced = 6 * WATT;
    core_priced = 2 * WATT;
    set_saturated(1);
    set_priced(pkg_priced, rail_priced, core_priced);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    check_scope("kp only, saturated", 0, pkg_priced + pkg_prop);
    check_scope("kp only, saturated", RAIL_SCOPE, rail_priced + rail_prop);
    check_scope("kp only, saturated", CORE_SCOPE, core_priced + core_prop);

    $display("kp only: saturation ends, each integrator stays at its priced sum");
    set_saturated(0);
    repeat (2) wait_valid();
    check_scope("kp only, released", 0, pkg_priced + pkg_prop);
    check_scope("kp only, released", RAIL_SCOPE, rail_priced + rail_prop);
    check_scope("kp only, released", CORE_SCOPE, core_priced + core_prop);
  endtask

  // Set the package limit and every rail limit in watts and amps, and the thermal limit in codes
  task automatic set_limits(longint package_watts, longint rail_amps, int therm_code);
    cfg.pkg_limit = budget_t'(package_watts * WATT);
    for (int r = 0; r < NUM_RAILS; r++) cfg.rail_limit[r] = rail_current_t'(rail_amps * WATT);
    cfg.therm_limit = temp_t'(therm_code);
  endtask

  // Integrators bounded by the moves flags
  task automatic test_windup_moves();
    longint grant;
    longint previous;
    $display("windup moves: package wound down from max, kp = 0");
    cfg.kp_pkg = 16'd0;
    cfg.ki_pkg = 16'd64;
    cfg.pkg_limit = budget_t'(40 * WATT);
    est.pkg_power = pkg_power_t'(80 * WATT);
    cfg.loop_en = 1;
    repeat (8) wait_valid();
    $display("windup moves: integrator above a set point of 100 W is held");
    cfg.pkg_limit = budget_t'(100 * WATT);
    budget.pkg_moves_used = 1;
    budget.pkg_priced = budget_t'(5 * WATT);
    wait_valid();
    wait_valid();
    grant = longint'(budget.pkg_grant);
    if (grant <= 100 * WATT || grant >= 200 * WATT)
      fail($sformatf("grant %0d not between the set point and max", grant));
    repeat (4) begin
      wait_valid();
      if (longint'(budget.pkg_grant) != grant)
        fail($sformatf("grant %0d moved above the set point, expected %0d", budget.pkg_grant, grant));
    end
    $display("windup moves: integrator falls below the set point with the flag set");
    cfg.pkg_limit = budget_t'(40 * WATT);
    repeat (8) wait_valid();
    if (longint'(budget.pkg_grant) >= 100 * WATT) fail("grant did not fall with the flag set");
    $display("windup moves: integrator rises to the set point of 100 W and stops there");
    cfg.pkg_limit = budget_t'(100 * WATT);
    previous = longint'(budget.pkg_grant);
    repeat (16) wait_valid();
    if (longint'(budget.pkg_grant) != 100 * WATT)
      fail($sformatf("grant %0d with the flag set, expected the set point %0d", budget.pkg_grant,
                     100 * WATT));
    if (previous >= 100 * WATT) fail("grant was not below the set point before the rise");

    // An error of 20 W gives p = 2.5 W and a step of 5 W
    $display("windup moves: kp = 0.125, the integrator at the set point is held");
    cfg.kp_pkg = 16'd32;
    for (int k = 1; k <= 3; k++) begin
      wait_valid();
      check_scope("held at the set point", 0, 100 * WATT + 5 * WATT / 2);
    end
    $display("windup moves: kp = 0.125, the integrator falls on a negative error");
    cfg.pkg_limit = budget_t'(40 * WATT);
    for (int k = 1; k <= 3; k++) begin
      wait_valid();
      check_scope("falling with the flag set", 0, 95 * WATT - k * 10 * WATT);
    end
    $display("windup moves: kp = 0.125, the integrator rises to the set point and the grant to p above it");
    cfg.pkg_limit = budget_t'(100 * WATT);
    for (int k = 1; k <= 8; k++) begin
      wait_valid();
      check_scope("climbing with kp", 0, clamp(70 * WATT + k * 5 * WATT, 100 * WATT) + 5 * WATT / 2);
    end

    $display("windup moves: kp = 0, flag cleared, the integrator rises past the set point");
    cfg.kp_pkg = 16'd0;
    budget.pkg_moves_used = 0;
    repeat (3) wait_valid();
    if (longint'(budget.pkg_grant) <= 100 * WATT) fail("grant held at the set point after the flag cleared");

    $display("windup moves: restart, every scope wound down from max with kp = 0");
    cfg.loop_en = 0;
    budget.pkg_moves_used = 0;
    cfg.kp_rail = '0;
    cfg.ki_rail = 16'd64;
    cfg.kp_therm = '0;
    cfg.ki_therm = 16'd16;
    cfg.pkg_limit = budget_t'(40 * WATT);
    est.pkg_power = pkg_power_t'(80 * WATT);
    for (int r = 0; r < NUM_RAILS; r++) begin
      cfg.rail_limit[r] = rail_current_t'(5 * WATT);
      est.rail_current[r] = rail_current_t'(15 * WATT);
    end
    cfg.therm_limit = temp_t'(368);
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(400);
    set_priced(110 * WATT, 12 * WATT, 3 * WATT / 2);
    wait_cycles(3);
    cfg.loop_en = 1;
    repeat (8) wait_valid();
    check_scope("wound down", 0, 120 * WATT);
    check_scope("wound down", RAIL_SCOPE, 20 * WATT);
    check_scope("wound down", CORE_SCOPE, 4 * WATT);

    // Package, rail 0 and core 0 flagged, rail 1 and core 1 as references
    budget.pkg_moves_used = 1;
    budget.rail_moves_used[0] = 1;
    budget.thermal_moves_used[0] = 1;

    // Rail 1 and core 1 keep their flags clear and, with kp = 0, run by the ordinary rule
    $display("windup moves: positive errors, rail and core above their priced sums are held, the package within an eighth of its set point integrates");
    est.pkg_power = pkg_power_t'(95 * WATT);
    set_limits(100, 20, 416);
    for (int k = 1; k <= 4; k++) begin
      wait_valid();
      check_scope("ordinary rule within an eighth of the set point", 0, 120 * WATT + k * 5 * WATT / 4);
      check_scope("held above the priced sum", RAIL_SCOPE, 20 * WATT);
      check_scope("held above the priced sum", CORE_SCOPE, 4 * WATT);
      check_scope("rail without the flag", RAIL_SCOPE + 1, 20 * WATT + k * 5 * WATT / 4);
      check_scope("core without the flag", CORE_SCOPE + 1, 4 * WATT + k * WATT / 4);
    end

    $display("windup moves: negative errors integrate down past the priced sums");
    set_limits(85, 5, 368);
    for (int k = 1; k <= 6; k++) begin
      wait_valid();
      check_scope("falling with the flag set", 0, 125 * WATT - k * 5 * WATT / 2);
      check_scope("falling with the flag set", RAIL_SCOPE, 20 * WATT - k * 5 * WATT / 2);
      check_scope("falling with the flag set", CORE_SCOPE, 4 * WATT - k * WATT / 2);
      check_scope("rail without the flag falling", RAIL_SCOPE + 1, 25 * WATT - k * 5 * WATT / 2);
      check_scope("core without the flag falling", CORE_SCOPE + 1, 5 * WATT - k * WATT / 2);
    end

    $display("windup moves: positive errors, rail and core rise to their priced sums and stop, the package rises past its own");
    set_limits(100, 20, 416);
    for (int k = 1; k <= 8; k++) begin
      wait_valid();
      check_scope("ordinary rule within an eighth of the set point", 0, 110 * WATT + k * 5 * WATT / 4);
      check_scope("rising to the priced sum", RAIL_SCOPE, clamp(5 * WATT + k * 5 * WATT / 4, 12 * WATT));
      check_scope("rising to the priced sum", CORE_SCOPE, clamp(WATT + k * WATT / 4, 3 * WATT / 2));
      check_scope("rail without the flag", RAIL_SCOPE + 1, 10 * WATT + k * 5 * WATT / 4);
      check_scope("core without the flag", CORE_SCOPE + 1, 2 * WATT + k * WATT / 4);
    end

    $display("windup moves: flags cleared, the integrators rise past their priced sums");
    budget.pkg_moves_used = 0;
    budget.rail_moves_used = '0;
    budget.thermal_moves_used = '0;
    for (int k = 1; k <= 3; k++) begin
      wait_valid();
      check_scope("released", 0, 120 * WATT + k * 5 * WATT / 4);
      check_scope("released", RAIL_SCOPE, 12 * WATT + k * 5 * WATT / 4);
      check_scope("released", CORE_SCOPE, 3 * WATT / 2 + k * WATT / 4);
    end

    // Rails with kp = 0.125 are bounded 1.5 W above their 12 W priced sum, cores with kp are not
    $display("windup moves: restart with kp = 0.125 on the rails and kp = 0.0625 on the cores, flags clear");
    cfg.loop_en = 0;
    cfg.kp_rail = 16'd32;
    cfg.kp_therm = 16'd16;
    est.pkg_power = pkg_power_t'(80 * WATT);
    set_limits(40, 5, 368);
    wait_cycles(3);
    cfg.loop_en = 1;
    repeat (8) wait_valid();
    check_scope("wound down", RAIL_SCOPE, 20 * WATT - 5 * WATT / 4);
    check_scope("wound down", CORE_SCOPE, 4 * WATT - WATT / 2);

    $display("windup moves: positive errors, rails above their bound are held, cores rise");
    set_limits(100, 20, 416);
    for (int k = 1; k <= 3; k++) begin
      wait_valid();
      check_scope("rail with kp held above its bound", RAIL_SCOPE, 20 * WATT + 5 * WATT / 8);
      check_scope("core with kp rising", CORE_SCOPE, 4 * WATT + k * WATT / 4 + WATT / 4);
    end

    $display("windup moves: negative errors, rails fall past their bound");
    set_limits(40, 5, 368);
    for (int k = 1; k <= 6; k++) begin
      wait_valid();
      check_scope("rail with kp falling", RAIL_SCOPE, 20 * WATT - k * 5 * WATT / 2 - 5 * WATT / 4);
      check_scope("core with kp falling", CORE_SCOPE, 19 * WATT / 4 - k * WATT / 2 - WATT / 2);
    end

    $display("windup moves: positive errors, rails rise to an eighth above their priced sums and stop, cores rise past it");
    set_limits(100, 20, 416);
    for (int k = 1; k <= 8; k++) begin
      wait_valid();
      check_scope("rail with kp rising to its bound", RAIL_SCOPE,
                  clamp(5 * WATT + k * 5 * WATT / 4, 27 * WATT / 2) + 5 * WATT / 8);
      check_scope("core with kp rising past its priced sum", CORE_SCOPE, 7 * WATT / 4 + k * WATT / 4 + WATT / 4);
    end
  endtask

  task automatic test_windup_low();
    longint held;
    int periods;
    $display("floored: kp = 0, limit 100 W, floor sum 60 W");
    cfg.kp_pkg  = 16'd0;
    cfg.ki_pkg  = 16'd64;
    plant_floor = 60 * WATT;
    cfg.loop_en = 1;
    run_plant(40);
    check_near("package power at 100 W", longint'(est.pkg_power), 100 * WATT, WATT);
    $display("floored: limit 40 W, below the floor sum");
    cfg.pkg_limit = budget_t'(40 * WATT);
    periods = 0;
    while (!budget.pkg_floored && periods < 40) begin
      run_plant(1);
      periods++;
    end
    if (!budget.pkg_floored) fail("package never floored");
    run_plant(2);
    held = longint'(budget.pkg_grant);
    run_plant(10);
    if (longint'(budget.pkg_grant) != held) fail("integrator moved down while floored");
    if (held <= 0) fail("floored grant wound down to 0");
    $display("floored: limit back to 100 W");
    cfg.pkg_limit = budget_t'(100 * WATT);
    run_plant(1);
    if (longint'(budget.pkg_grant) <= held)
      fail("first period after the raise did not integrate upward");
    periods = 1;
    while (longint'(est.pkg_power) < 99 * WATT && periods < 20) begin
      run_plant(1);
      periods++;
    end
    $display("floored: recovered in %0d periods", periods);
    if (periods >= 20) fail("no recovery from the floor within 20 periods");
    $display("low side: limit 0 drives the grant to 0, then recovers");
    plant_floor = 0;
    cfg.kp_pkg = 16'd64;
    cfg.pkg_limit = '0;
    run_plant(60);
    if (budget.pkg_grant != '0) fail("grant not at 0 with a zero limit");
    cfg.pkg_limit = budget_t'(50 * WATT);
    run_plant(1);
    if (budget.pkg_grant == '0) fail("grant stuck at 0 after the limit rose");
  endtask

  task automatic test_pred();
    longint without;
    $display("predictor: deltas ignored held_grant the first pred_valid");
    cfg.kp_pkg = 16'd256;
    cfg.ki_pkg = 16'd0;
    cfg.pkg_limit = budget_t'(100 * WATT);
    est.pkg_power = pkg_power_t'(160 * WATT);
    budget.pkg_pred_delta = 31'(-30 * WATT);
    for (int r = 0; r < NUM_RAILS; r++)
      budget.rail_pred_delta[r] = 28'(-2 * WATT * longint'(r) - 2 * WATT);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    without = longint'(budget.pkg_grant);
    $display("predictor: pred_valid pulse");
    budget.pred_valid = 1;
    wait_cycles(1);
    budget.pred_valid = 0;
    repeat (2) wait_valid();
    if (longint'(budget.pkg_grant) - without != 30 * WATT) begin
      fail($sformatf("delta changed the grant by %0d", longint'(budget.pkg_grant) - without));
    end
    $display("predictor: re-enable forgets the deltas");
    cfg.loop_en = 0;
    wait_cycles(10);
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    if (longint'(budget.pkg_grant) != without)
      fail("delta used after re-enable without pred_valid");
    $display("predictor: pred_valid in the start cycle");
    cfg.loop_en = 0;
    wait_cycles(1);
    cfg.loop_en = 1;
    wait_cycles(1);
    budget.pred_valid = 1;
    wait_cycles(1);
    budget.pred_valid = 0;
    wait_valid();
    if (longint'(budget.pkg_grant) == without) fail("pred_valid in the start cycle ignored");
  endtask

  // Errors and sums on both sides of the 16-bit carry boundary of every adder
  task automatic test_carry();
    longint errors_list[] = '{
        65535,
        65536,
        65537,
        -65535,
        -65536,
        -65537,
        131071,
        -131072,
        (1 << 24) - 1,
        -(1 << 24),
        (1 << 30) - 1,
        -(1 << 30) + 3
    };
    $display("carry: unit gains, %0d errors around the carry boundaries", errors_list.size());
    cfg.pkg_limit = budget_t'(1 << 29);
    cfg.pkg_max = budget_t'((1 << 30) - 1);
    cfg.rail_max = budget_t'((1 << 17) + 3);
    cfg.core_max = power_t'((1 << 20) - 1);
    cfg.kp_pkg = 16'd256;
    cfg.ki_pkg = 16'd256;
    cfg.kp_rail = 16'd256;
    cfg.ki_rail = 16'd256;
    cfg.kp_therm = 16'd1024;
    cfg.ki_therm = 16'd4;
    cfg.therm_limit = temp_t'(512);

    // Price every scope at full scale, so that the rails reach max
    set_priced('1, '1, '1);
    cfg.loop_en = 1;
    foreach (errors_list[k]) begin
      longint e;
      e = errors_list[k];
      est.pkg_power = pkg_power_t'((1 << 29) - (e >>> 1));
      budget.pkg_pred_delta = 31'((e >>> 1) - e);
      budget.pred_valid = 1;
      for (int r = 0; r < NUM_RAILS; r++) begin
        cfg.rail_limit[r]   = rail_current_t'((1 << 26) + r);
        est.rail_current[r] = rail_current_t'((1 << 26) - (e >>> 5));
      end
      for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'(512 - (k - 6) - (c % 3));
      wait_valid();
      if (k % 4 == 3)
        $display(
            "carry: %0d of %0d errors, %0d periods checked",
            k + 1,
            errors_list.size(),
            periods_checked
        );
    end
    budget.pred_valid = 0;
    wait_valid();
  endtask

  // Draw each corner on its own so that they also meet
  function automatic bit one_in(int count);
    return $urandom_range(1, count) == 1;
  endfunction

  task automatic randomize_inputs();
    cfg.pkg_limit = one_in(4) ? budget_t'($urandom) : budget_t'($urandom_range(0, 32'(300 * WATT)));
    for (int r = 0; r < NUM_RAILS; r++) cfg.rail_limit[r] = rail_current_t'($urandom);
    cfg.therm_limit = temp_t'($urandom);
    cfg.kp_pkg = one_in(4) ? '0 : gain_t'($urandom);
    cfg.ki_pkg = one_in(3) ? '0 : gain_t'($urandom);
    cfg.kp_rail = one_in(5) ? '0 : one_in(4) ? gain_t'($urandom) : gain_t'($urandom_range(1, 1024));
    cfg.ki_rail = one_in(3) ? '0 : gain_t'($urandom_range(0, 256));
    cfg.kp_therm = gain_t'($urandom);
    cfg.ki_therm = gain_t'($urandom_range(0, 512));
    cfg.pkg_max = one_in(3) ? '1 : budget_t'($urandom_range(0, 32'(400 * WATT)));
    cfg.rail_max = budget_t'($urandom);
    cfg.core_max = one_in(4) ? '0 : power_t'($urandom);
    est.pkg_power = pkg_power_t'($urandom);
    for (int r = 0; r < NUM_RAILS; r++) est.rail_current[r] = rail_current_t'($urandom);
    for (int c = 0; c < NUM_CORES; c++) temp.temp[c] = temp_t'($urandom);
    budget.pkg_floored   = $urandom_range(0, 3) == 0;
    budget.pkg_saturated = $urandom_range(0, 3) == 0;
    budget.pkg_moves_used = $urandom_range(0, 3) == 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      budget.rail_floored[r] = $urandom_range(0, 3) == 0;
      budget.rail_saturated[r] = $urandom_range(0, 3) == 0;
      budget.rail_moves_used[r] = $urandom_range(0, 3) == 0;
      budget.rail_pred_delta[r] = 28'($urandom);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      budget.thermal_floored[c]   = $urandom_range(0, 3) == 0;
      budget.thermal_saturated[c] = $urandom_range(0, 3) == 0;
      budget.thermal_moves_used[c] = $urandom_range(0, 3) == 0;
    end
    budget.pkg_priced = one_in(3) ? budget_t'($urandom) :
        budget_t'($urandom_range(0, 32'(300 * WATT)));
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_priced[r] = budget_t'($urandom);
    for (int c = 0; c < NUM_CORES; c++) budget.thermal_priced[c] = power_t'($urandom);
    budget.pkg_pred_delta = 31'($urandom);
    budget.pred_valid = $urandom_range(0, 30) == 0;

    // Put the package's set point and priced sum a little above its
    // integrator, measure it up to a quarter below the set point, on both
    // sides of the eighth where the moves bound changes, and flag its moves.
    // A small kp and no max keep the output off its clamps, and without kp a
    // ki of 2 or more, so that one step can reach either bound.
    if (one_in(2)) begin
      longint base;
      base = model_integ[0];
      cfg.pkg_limit = budget_t'(base + $urandom_range(0, 32'((base >> 2) + WATT)));
      budget.pkg_priced = budget_t'(base + $urandom_range(0, 32'((base >> 2) + WATT)));
      est.pkg_power = pkg_power_t'(cfg.pkg_limit - $urandom_range(0, 32'(cfg.pkg_limit >> 2)));
      budget.pkg_pred_delta = '0;
      budget.pkg_saturated = 0;
      budget.pkg_moves_used = 1;
      cfg.pkg_max = '1;
      cfg.kp_pkg = one_in(2) ? '0 : gain_t'($urandom_range(1, 64));
      cfg.ki_pkg = gain_t'($urandom_range(cfg.kp_pkg == '0 ? 512 : 0, 1024));
    end

    // Price rails and cores so that an eighth above the priced sum falls
    // between three and five quarters of the integrator
    if (one_in(2)) begin
      for (int r = 0; r < NUM_RAILS; r++)
        budget.rail_priced[r] = budget_t'(model_integ[1+r] * $urandom_range(6, 10) / 9);
      for (int c = 0; c < NUM_CORES; c++)
        budget.thermal_priced[c] = power_t'(model_integ[1+NUM_RAILS+c] * $urandom_range(6, 10) / 9);
    end

    // Every policy but the hybrid one keeps the package limit
    cfg.policy = policy_e'($urandom_range(0, 4));
    cfg.pol_gain = gain_t'($urandom);
    cfg.pol_guard = vrail_t'($urandom);
    for (int r = 0; r < NUM_RAILS; r++) rail.margin[r] = vdiff_t'($urandom);
  endtask

  task automatic test_random();
    $display("random: %0d rounds of random inputs, gains and enables", RANDOM_ROUNDS);
    for (int k = 0; k < RANDOM_ROUNDS; k++) begin
      int gap;
      gap = $urandom_range(1, PERIOD - 1);
      randomize_inputs();
      wait_cycles(1);
      budget.pred_valid = 0;
      if ($urandom_range(0, 9) == 0) cfg.loop_en = !cfg.loop_en;
      else cfg.loop_en = 1;
      wait_cycles(gap);
      if (k % 160 == 159)
        $display("random: %0d of %0d, %0d periods checked", k + 1, RANDOM_ROUNDS, periods_checked);
    end
    cfg.loop_en = 1;
    repeat (2) wait_valid();
    $display(
        "random: steps blocked up %0d, down %0d, integrator clamped high %0d, low %0d, output clamped high %0d, low %0d",
        branch_count[0], branch_count[1], branch_count[2], branch_count[3], branch_count[4],
        branch_count[5]);
    $display("random: terms beyond 2^30, proportional %0d, integral %0d", branch_count[6],
             branch_count[7]);
    $display("random: integrator clamped to the priced sum %0d, raised to it %0d, set to max with zero gains %0d",
             branch_count[8], branch_count[10], branch_count[9]);
    $display("random: package climb stopped at the set point with kp 0 %0d, with kp %0d, within an eighth past its priced sum %0d",
             branch_count[11], branch_count[16], branch_count[13]);
    $display("random: rails and cores stopped at the priced sum with moves %0d, rails with kp an eighth above it without %0d, held above it %0d",
             branch_count[12], branch_count[14], branch_count[15]);
    $display("random: rails with kp 0 and cores past an eighth above the priced sum without moves %0d",
             branch_count[17]);
    for (int b = 0; b < 18; b++) begin
      if (branch_count[b] == 0) fail($sformatf("model branch %0d never exercised", b));
    end
  endtask

  // Hybrid trim cases of the control model, one period each
  typedef struct {
    longint policy;
    longint gain;
    longint guard;
    longint limit;
    longint power;
    longint kp;
    longint ki;
    longint top;
    longint gap;
    longint trim;
    longint grant;
    int first_event;
    int events;
  } hybrid_period_t;

  hybrid_period_t hybrid_periods[$];
  int event_rail[$];
  int event_offset[$];
  longint event_margin[$];

  task automatic load_hybrid(output bit loaded);
    string build_dir;
    string path;
    int fd;
    int count;
    loaded = 0;
    if (!$value$plusargs("build_dir=%s", build_dir)) begin
      fail("+build_dir= is required");
      return;
    end
    path = {build_dir, "/cap/hybrid_", BUILD_NAME, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    if ($fscanf(fd, "%d", count) != 1) begin
      fail($sformatf("no period count in %s", path));
      $fclose(fd);
      return;
    end
    for (int k = 0; k < count; k++) begin
      hybrid_period_t p;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d",
              p.policy,
              p.gain,
              p.guard,
              p.limit,
              p.power,
              p.kp,
              p.ki,
              p.top,
              p.gap,
              p.trim,
              p.grant,
              p.events
          ) != 12) begin
        fail($sformatf("period %0d of %s does not parse", k, path));
        $fclose(fd);
        return;
      end
      p.first_event = event_rail.size();
      for (int e = 0; e < p.events; e++) begin
        int rail_index;
        int offset;
        longint margin;
        if ($fscanf(
                fd, "%d %d %d", rail_index, offset, margin
            ) != 3 || rail_index >= NUM_RAILS || offset >= PERIOD) begin
          fail($sformatf("event %0d of period %0d in %s does not parse", e, k, path));
          $fclose(fd);
          return;
        end
        event_rail.push_back(rail_index);
        event_offset.push_back(offset);
        event_margin.push_back(margin);
      end
      hybrid_periods.push_back(p);
    end
    $fclose(fd);
    $display("hybrid: %0d periods and %0d margin events from %s", hybrid_periods.size(),
             event_rail.size(), path);
    loaded = 1;
  endtask

  // Settings that must not be latched, driven in the cycles after a start
  task automatic drive_decoys();
    cfg.policy = policy_e'($urandom_range(0, 7));
    cfg.pol_gain = gain_t'($urandom);
    cfg.pol_guard = vrail_t'($urandom);
    cfg.pkg_limit = budget_t'($urandom);
    cfg.kp_pkg = gain_t'($urandom);
    cfg.ki_pkg = gain_t'($urandom);
    cfg.pkg_max = budget_t'($urandom);
    est.pkg_power = pkg_power_t'($urandom);
  endtask

  task automatic test_hybrid();
    bit loaded;
    load_hybrid(loaded);
    if (!loaded) return;
    foreach (hybrid_periods[k]) begin
      hybrid_period_t p;
      int e;
      p = hybrid_periods[k];
      if (p.gap > 0 || !cfg.loop_en) begin
        cfg.loop_en = 0;
        wait_cycles((p.gap > 0) ? int'(p.gap) : 1);
        cfg.loop_en = 1;
        wait_cycles(1);
      end
      if (!status.period_tick) begin
        fail($sformatf("hybrid: period %0d did not start when expected", k));
        return;
      end

      // Settings of the start cycle, then the margins cycle by cycle
      cfg.policy = policy_e'(3'(p.policy));
      cfg.pol_gain = gain_t'(p.gain);
      cfg.pol_guard = vrail_t'(p.guard);
      cfg.pkg_limit = budget_t'(p.limit);
      cfg.kp_pkg = gain_t'(p.kp);
      cfg.ki_pkg = gain_t'(p.ki);
      cfg.pkg_max = budget_t'(p.top);
      est.pkg_power = pkg_power_t'(p.power);
      model_trim = p.trim;
      model_grant = p.grant;
      model_grant_known = 1'b1;
      e = p.first_event;
      for (int offset = 0; offset < PERIOD; offset++) begin
        if (offset == 1) drive_decoys();
        while (e < p.first_event + p.events && event_offset[e] == offset) begin
          rail.margin[event_rail[e]] = vdiff_t'(event_margin[e]);
          e++;
        end
        wait_cycles(1);
      end
      if (k % 10 == 9) begin
        $display("hybrid: %0d of %0d periods, %0d trims and %0d grants checked", k + 1,
                 hybrid_periods.size(), trims_checked, grants_checked);
      end
    end
    model_grant_known = 1'b0;
    model_trim = 0;
    cfg.loop_en = 0;
    wait_cycles(3);
    if (grants_checked != hybrid_periods.size())
      fail($sformatf("%0d of %0d grants checked", grants_checked, hybrid_periods.size()));
    if (trims_checked < 8) fail($sformatf("only %0d periods with a trim", trims_checked));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("capping loop tb: %0d cores, %0d rails, test %s", NUM_CORES, NUM_RAILS, test_name);
    set_defaults();
    rst_n = 0;
    wait_cycles(5);
    rst_n = 1;
    wait_cycles(3);
    case (test_name)
      "period": test_period();
      "step": test_step();
      "windup_high": test_windup_high();
      "windup_moves": test_windup_moves();
      "windup_low": test_windup_low();
      "windup_priced": test_windup_priced();
      "zero_gain": test_zero_gain();
      "windup_release": test_windup_release();
      "windup_follow": test_windup_follow();
      "windup_kp_only": test_windup_kp_only();
      "pred": test_pred();
      "carry": test_carry();
      "random": test_random();
      "hybrid": test_hybrid();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(2);
    if (periods_checked == 0) fail("no period was checked");
    $display("%0d periods checked against the model, %0d errors", periods_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Stop a hung test
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

endmodule
