// Budget allocator

module msk_budget_allocator
  import msk_pkg::*;
  import msk_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    msk_cfg_if.alloc cfg,
    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.allocator budget,
    msk_opstate_if.consumer opstate,
    msk_cap_if.consumer thermal_cap,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    msk_idle_if.consumer idle,
    msk_target_if.allocator target,
    msk_status_if.alloc status
);

  // Sizes
  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned GROUP_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3;
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned PKG_SUM_W = POWER_W + CORE_W;
  localparam int unsigned DELTA_W = POWER_W + LOCAL_W + 1;

  // Schedule
  localparam int unsigned SUM_LATENCY = CORE_W;
  localparam int unsigned GUARD_START = 3;
  localparam int unsigned STEP_W = ALLOC_STEP_W;

  state_e state;
  logic [STEP_W-1:0] step;
  logic step_last;
  logic alloc_pending;
  logic grant_seen;
  logic [CORE_W-1:0] rot;

  // Mirrors of interface strobes for the bound checker
  logic grant_valid;
  logic alloc_run;
  logic pred_strobe;
  logic fill_valid;
  logic trim_valid;
  assign grant_valid = budget.valid;
  assign pred_strobe = budget.pred_valid;
  assign alloc_run   = !(state inside {ST_IDLE, ST_PREP, ST_PRED, ST_PRED_SUM, ST_DEMAND});
  assign fill_valid  = (state == ST_TRIM) && (step == '0);
  assign trim_valid  = (state == ST_OUT) && (step == '0);

  // Tables latched for each commit
  activity_t act_unit[NUM_CORES];
  freq_t [NUM_LEVELS-1:0] freq_l;
  leak_t [LEAK_ENTRIES-1:0] leak_l;
  scale_t [NUM_LEVELS-1:0] vscale_l;
  logic [VOFF_W-1:0] voffset_l[NUM_LEVELS];
  logic [NUM_CORES-1:0] wake_l;
  logic tables_ready;
  power_t window_power[NUM_CORES];
  power_t previous_power[NUM_CORES];

  // Inputs latched with the capping result
  budget_t grant_l;
  budget_t rail_budget_l[NUM_RAILS];
  power_t thermal_l[NUM_CORES];
  temp_t temp_l[NUM_CORES];
  level_t ceil_l[NUM_CORES];
  level_t floor_l[NUM_CORES];
  policy_e policy_l;
  logic [POL_COUNT_W-1:0] count_l;
  level_t kfloor[NUM_RAILS];
  level_t kown[NUM_RAILS];
  logic [NUM_CORES-1:0] active;

  // Levels of the demand pass
  class_t class_l[NUM_CORES];
  logic [NUM_CORES-1:0] can_raise;
  logic [NUM_CORES-1:0] can_cut;
  level_t demand_ceil[NUM_CORES];
  level_t demand_ceil_volt[NUM_CORES];
  level_t demand_hold[NUM_CORES];
  level_t demand_hold_volt[NUM_CORES];
  level_t demand_up[NUM_CORES];
  level_t demand_up_volt[NUM_CORES];
  level_t demand_down[NUM_CORES];
  level_t demand_down_volt[NUM_CORES];

  // Window and committed levels for the predictor
  level_t lvl_window[NUM_CORES];
  freq_t freq_window[NUM_CORES];
  level_t lvl_commit[NUM_CORES];
  level_t kwindow[NUM_RAILS];
  level_t kcommit[NUM_RAILS];
  scale_t scale_window[NUM_RAILS];
  logic [VOFF_W-1:0] voffset_window[NUM_RAILS];

  // Working state
  level_t krail[NUM_RAILS];
  level_t lo[NUM_CORES];
  power_t floor_price[NUM_CORES];
  power_t price[NUM_CORES];
  power_t price_up[NUM_CORES];
  power_t price_volt[NUM_CORES];
  power_t price_low[NUM_CORES];
  power_t price_low_volt[NUM_CORES];
  power_t core_budget[NUM_CORES];
  limit_e binding[NUM_CORES];
  power_t pred_window[NUM_CORES];
  power_t pred_commit[NUM_CORES];
  power_t demand_price[NUM_CORES];
  power_t demand_floor[NUM_CORES];
  power_t hold_price[NUM_CORES];
  power_t raise_price[NUM_CORES];
  power_t cut_price[NUM_CORES];
  logic [NUM_CORES-1:0] fill_accept;
  logic [NUM_CORES-1:0] fill_lift;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic share_valid;
  logic guard_out_valid;
  logic scan_busy;
  logic scan_start;
  logic pass_issue;
  pass_e pass_kind;
  logic [GROUP_W-1:0] pass_group;
  pass_e pass_kind_next;
  logic [GROUP_W-1:0] pass_group_next;

  msk_alloc_sequencer #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .window_done(est.window_done),
      .grant_valid(budget.valid),
      .share_valid(share_valid),
      .guard_out_valid(guard_out_valid),
      .scan_busy(scan_busy),
      .scan_start(scan_start),
      .state(state),
      .step(step),
      .step_last(step_last),
      .alloc_pending(alloc_pending),
      .grant_seen(grant_seen),
      .rot(rot),
      .pass_issue(pass_issue),
      .pass_kind(pass_kind),
      .pass_group(pass_group),
      .pass_kind_next(pass_kind_next),
      .pass_group_next(pass_group_next)
  );

  // ---------------------------------------------------------------------------
  // Commit work, capping result latch and demand pass levels
  // ---------------------------------------------------------------------------

  logic prep_issue;
  logic prep_load;
  logic prep_first;
  logic alloc_first;
  logic pred_first;
  logic demand_first;
  logic [GROUP_W-1:0] prep_group;
  assign prep_issue = (state == ST_PREP) && (step < STEP_W'(NUM_RAILS));
  assign prep_load = state == ST_PREP;
  assign prep_first = (state == ST_PREP) && (step == '0);
  assign alloc_first = state == ST_START;
  assign pred_first = (state == ST_PRED) && (step == '0);
  assign demand_first = (state == ST_DEMAND) && (step == '0);
  assign prep_group = GROUP_W'(step);

  msk_alloc_inputs #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_inputs (
      .clk(clk),
      .rst_n(rst_n),
      .prep_issue(prep_issue),
      .prep_load(prep_load),
      .prep_first(prep_first),
      .prep_group(prep_group),
      .alloc_first(alloc_first),
      .pred_first(pred_first),
      .demand_first(demand_first),
      .cfg(cfg),
      .est(est),
      .temp(temp),
      .budget(budget),
      .opstate(opstate),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .act_unit(act_unit),
      .freq_l(freq_l),
      .leak_l(leak_l),
      .vscale_l(vscale_l),
      .voffset_l(voffset_l),
      .wake_l(wake_l),
      .tables_ready(tables_ready),
      .window_power(window_power),
      .previous_power(previous_power),
      .grant_l(grant_l),
      .rail_budget_l(rail_budget_l),
      .thermal_l(thermal_l),
      .temp_l(temp_l),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .policy_l(policy_l),
      .count_l(count_l),
      .kfloor(kfloor),
      .kown(kown),
      .active(active),
      .class_l(class_l),
      .can_raise(can_raise),
      .can_cut(can_cut),
      .demand_hold(demand_hold),
      .demand_hold_volt(demand_hold_volt),
      .demand_up(demand_up),
      .demand_up_volt(demand_up_volt),
      .demand_down(demand_down),
      .demand_down_volt(demand_down_volt),
      .lvl_window(lvl_window),
      .freq_window(freq_window),
      .lvl_commit(lvl_commit),
      .kwindow(kwindow),
      .kcommit(kcommit),
      .scale_window(scale_window),
      .voffset_window(voffset_window)
  );

  msk_alloc_demand_ceiling #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_demand_ceiling (
      .clk(clk),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .kfloor(kfloor),
      .demand_ceil(demand_ceil),
      .demand_ceil_volt(demand_ceil_volt)
  );

  // ---------------------------------------------------------------------------
  // Price lanes: one rail's cores per cycle, three candidates per core
  // ---------------------------------------------------------------------------

  logic search_start;
  logic volt_plan;
  logic level_clip;
  logic share_present;
  logic [RAIL_SUM_W-1:0] sum_rail[NUM_RAILS];
  logic [PKG_SUM_W-1:0] sum_total;
  logic [NUM_CORES-1:0] share_thermal_floored;
  assign search_start = alloc_first;
  assign volt_plan = state == ST_VOLT;
  assign level_clip = (state == ST_RAIL_FINE) && step_last;

  msk_alloc_lanes #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .pass_issue(pass_issue),
      .pass_kind(pass_kind),
      .pass_group(pass_group),
      .pass_kind_next(pass_kind_next),
      .pass_group_next(pass_group_next),
      .search_start(search_start),
      .volt_plan(volt_plan),
      .level_clip(level_clip),
      .budget_sum(sum_rail),
      .budget_total(sum_total),
      .grant_l(grant_l),
      .rail_budget_l(rail_budget_l),
      .act_unit(act_unit),
      .temp_l(temp_l),
      .freq_l(freq_l),
      .leak_l(leak_l),
      .vscale_l(vscale_l),
      .voffset_l(voffset_l),
      .wake_l(wake_l),
      .floor_l(floor_l),
      .ceil_l(ceil_l),
      .kfloor(kfloor),
      .kown(kown),
      .present_shares(share_present),
      .demand_ceil(demand_ceil),
      .demand_ceil_volt(demand_ceil_volt),
      .demand_hold(demand_hold),
      .demand_hold_volt(demand_hold_volt),
      .demand_up(demand_up),
      .demand_up_volt(demand_up_volt),
      .demand_down(demand_down),
      .demand_down_volt(demand_down_volt),
      .lvl_window(lvl_window),
      .freq_window(freq_window),
      .lvl_commit(lvl_commit),
      .kwindow(kwindow),
      .kcommit(kcommit),
      .scale_window(scale_window),
      .voffset_window(voffset_window),
      .core_budget(core_budget),
      .thermal_l(thermal_l),
      .hot(share_thermal_floored),
      .lo(lo),
      .krail(krail),
      .floor_price(floor_price),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .price_low(price_low),
      .price_low_volt(price_low_volt),
      .pred_window(pred_window),
      .pred_commit(pred_commit),
      .demand_price(demand_price),
      .demand_floor(demand_floor),
      .hold_price(hold_price),
      .raise_price(raise_price),
      .cut_price(cut_price)
  );


  // ---------------------------------------------------------------------------
  // Shared sum trees
  // ---------------------------------------------------------------------------

  power_t sum_in[NUM_CORES];
  power_t paid_budget[NUM_CORES];
  power_t fill_price[NUM_CORES];

  // Count a core whose budget is below its floor price at the floor price,
  // because it costs that much at its rail's floor voltage
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      paid_budget[c] <= (core_budget[c] < floor_price[c]) ? floor_price[c] : core_budget[c];
    end
  end
  power_t final_price[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      unique case (state)
        ST_PRED, ST_PRED_SUM: sum_in[c] = pred_window[c];
        ST_OWN_COARSE, ST_OWN_FINE, ST_VOLT: sum_in[c] = paid_budget[c];
        ST_FINAL, ST_FILL: sum_in[c] = price[c];
        ST_TRIM: sum_in[c] = fill_price[c];
        ST_OUT: sum_in[c] = final_price[c];
        default: sum_in[c] = floor_price[c];
      endcase
    end
  end

  // Only the commit tree reads its rail sums a cycle early
  // verilator lint_off UNUSEDSIGNAL
  logic [RAIL_SUM_W-1:0] sum_rail_lead[NUM_RAILS];
  // verilator lint_on UNUSEDSIGNAL

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_sum (
      .clk(clk),
      .in_value(sum_in),
      .rail_sum(sum_rail),
      .rail_lead(sum_rail_lead),
      .total(sum_total)
  );

  // The commit tree sums the voltage steps during the fill round
  logic [RAIL_SUM_W-1:0] commit_rail[NUM_RAILS];
  logic [RAIL_SUM_W-1:0] commit_lead[NUM_RAILS];
  logic [PKG_SUM_W-1:0] commit_total;
  logic [NUM_RAILS-1:0] commit_fill;
  power_t commit_in[NUM_CORES];
  power_t rise_volt[NUM_CORES];

  // Switch the commit tree over from a register, one copy per rail, a cycle
  // into the fill pass. The round's voltage steps are valid only from the
  // pass's second cycle, which is the first whose sum the round takes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_fill <= '0;
    end else begin
      commit_fill <= {NUM_RAILS{state == ST_FILL}};
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      commit_in[c] = commit_fill[c/PER_RAIL] ? rise_volt[c] : pred_commit[c];
    end
  end

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_commit_sum (
      .clk(clk),
      .in_value(commit_in),
      .rail_sum(commit_rail),
      .rail_lead(commit_lead),
      .total(commit_total)
  );

  // ---------------------------------------------------------------------------
  // Demand scan
  // ---------------------------------------------------------------------------

  logic scan_hold;
  demand_entry_t bank[NUM_CORES];
  level_t bank_ceiling[NUM_CORES];
  key_t demand_total;
  key_t hold_total;
  power_t cheap_raise;
  logic [RAIL_SUM_W-1:0] rail_hold[NUM_RAILS];
  logic [NUM_CORES-1:0] raise_lifts;
  logic [DEMAND_RECIP_W-1:0] demand_recip;
  logic [DEMAND_SHIFT_W-1:0] demand_shift;

  // Start the scan in the cycle after the pass, as the last prices come in,
  // unless a capping result stopped the pass
  always_ff @(posedge clk) begin
    if (!rst_n) scan_start <= 1'b0;
    else scan_start <= (state == ST_DEMAND) && step_last && !grant_seen;
  end

  // Mark the raises that lift their rail's present voltage
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) raise_lifts[c] = demand_up_volt[c] != demand_hold_volt[c];
  end

  // Keep the bank in force from the capping result to the allocation's end
  assign scan_hold = alloc_pending || budget.valid || alloc_run;

  msk_alloc_scan #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(scan_start),
      .demand_price(demand_price),
      .floor_price(demand_floor),
      .hold_price(hold_price),
      .raise_price(raise_price),
      .cut_price(cut_price),
      .window_power(window_power),
      .previous_power(previous_power),
      .class_id(class_l),
      .ceiling(ceil_l),
      .can_raise(can_raise),
      .can_cut(can_cut),
      .raise_lifts(raise_lifts),
      .hold(scan_hold),
      .busy(scan_busy),
      .bank(bank),
      .bank_ceiling(bank_ceiling),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .cheap_raise(cheap_raise),
      .rail_hold(rail_hold),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift)
  );

  // ---------------------------------------------------------------------------
  // Shares and core budgets
  // ---------------------------------------------------------------------------

  logic share_capture;
  logic share_pkg_floored;
  logic [NUM_RAILS-1:0] share_rail_floored;
  assign share_capture = (state == ST_SHARE) && (step == STEP_W'(SUM_LATENCY));

  msk_alloc_share #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_share (
      .clk(clk),
      .rst_n(rst_n),
      .capture(share_capture),
      .policy(policy_l),
      .count(count_l),
      .active(active),
      .ceiling(ceil_l),
      .bank_ceiling(bank_ceiling),
      .floor_total(sum_total),
      .floor_rail(sum_rail),
      .floor_price(floor_price),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .thermal(thermal_l),
      .bank(bank),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .cheap_raise(cheap_raise),
      .rail_hold(rail_hold),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift),
      .out_valid(share_valid),
      .core_budget(core_budget),
      .binding(binding),
      .present_shares(share_present),
      .pkg_floored(share_pkg_floored),
      .rail_floored(share_rail_floored),
      .thermal_floored(share_thermal_floored)
  );

  // ---------------------------------------------------------------------------
  // Fill round and trim pass
  // ---------------------------------------------------------------------------

  logic fill_capture;
  logic [NUM_CORES-1:0] fill_rail_accept;
  logic [NUM_RAILS-1:0] fill_rail_refused;
  logic [NUM_CORES-1:0] fill_heat_refused;
  logic [NUM_CORES-1:0] fill_payer;
  logic [NUM_RAILS-1:0] fill_lifted;
  logic [DELTA_W-1:0] fill_delta[NUM_CORES];
  assign fill_capture = (state == ST_FILL) && (step == STEP_W'(SUM_LATENCY + 1));

  msk_alloc_round #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_round (
      .clk(clk),
      .capture(fill_capture),
      .level(lo),
      .ceil_level(ceil_l),
      .rail_level(krail),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .thermal(thermal_l),
      .hot(share_thermal_floored),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .price_total(sum_total),
      .price_rail(sum_rail),
      .step_lead(commit_lead),
      .rot(rot),
      .rise_volt(rise_volt),
      .delta(fill_delta),
      .rail_accept(fill_rail_accept),
      .rail_refused(fill_rail_refused),
      .heat_refused(fill_heat_refused),
      .accept(fill_accept),
      .lift(fill_lift),
      .payer(fill_payer),
      .lifted(fill_lifted)
  );

  // Note the scopes whose budget refused no raise of the fill round under
  // Power and Gradient. Their cores are held back by the moves alone.
  logic moves_policy;
  logic moves_used;
  logic [NUM_RAILS-1:0] rail_moves_used;
  logic [NUM_CORES-1:0] thermal_moves_used;
  assign moves_policy = policy_l inside {POLICY_POWER, POLICY_GRADIENT};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moves_used <= 1'b0;
      rail_moves_used <= '0;
      thermal_moves_used <= '0;
    end else if (fill_valid) begin
      moves_used <= moves_policy && !(|(fill_rail_accept & ~fill_accept));
      rail_moves_used <= moves_policy ? ~fill_rail_refused : '0;
      thermal_moves_used <= moves_policy ? ~fill_heat_refused : '0;
    end
  end

  logic trim_total_take;
  logic trim_keep;
  logic [NUM_CORES-1:0] trim_star;
  logic [NUM_CORES-1:0] trim_taken;
  level_t final_level[NUM_CORES];
  assign trim_total_take = (state == ST_TRIM) && (step == STEP_W'(SUM_LATENCY + 1));

  msk_alloc_trim #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_trim (
      .clk(clk),
      .total_take(trim_total_take),
      .accept(fill_accept),
      .rail_accept(fill_rail_accept),
      .payer(fill_payer),
      .lifted(fill_lifted),
      .delta(fill_delta),
      .level(lo),
      .floor_level(floor_l),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .price_low(price_low),
      .price_low_volt(price_low_volt),
      .grant(grant_l),
      .rot(rot),
      .price_total(sum_total),
      .fill_price(fill_price),
      .keep(trim_keep),
      .star(trim_star),
      .taken(trim_taken),
      .final_level(final_level),
      .final_price(final_price)
  );

  // ---------------------------------------------------------------------------
  // Reasons, flags and budgets out
  // ---------------------------------------------------------------------------

  logic sat_capture;
  logic guard_in_valid;
  logic out_state;
  logic tgt_valid;
  level_t tgt_level[NUM_CORES];
  power_t tgt_budget[NUM_CORES];
  limit_e tgt_reason[NUM_CORES];
  assign sat_capture = (state == ST_OUT) && (step == STEP_W'(SUM_LATENCY));
  assign guard_in_valid = (state == ST_OUT) && (step == STEP_W'(GUARD_START));
  assign out_state = state == ST_OUT;

  msk_alloc_output #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_first(alloc_first),
      .tables_ready(tables_ready),
      .out_state(out_state),
      .sat_capture(sat_capture),
      .guard_in_valid(guard_in_valid),
      .final_level(final_level),
      .final_price(final_price),
      .price(price),
      .core_budget(core_budget),
      .binding(binding),
      .moves_used(moves_used),
      .rail_moves_in(rail_moves_used),
      .thermal_moves_in(thermal_moves_used),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .thermal_l(thermal_l),
      .grant_l(grant_l),
      .rail_budget_l(rail_budget_l),
      .sum_total(sum_total),
      .sum_rail(sum_rail),
      .share_pkg_floored(share_pkg_floored),
      .share_rail_floored(share_rail_floored),
      .share_thermal_floored(share_thermal_floored),
      .guard_out_valid(guard_out_valid),
      .tgt_valid(tgt_valid),
      .tgt_level(tgt_level),
      .tgt_budget(tgt_budget),
      .tgt_reason(tgt_reason),
      .pkg_floored(budget.pkg_floored),
      .rail_floored(budget.rail_floored),
      .thermal_floored(budget.thermal_floored),
      .pkg_saturated(budget.pkg_saturated),
      .rail_saturated(budget.rail_saturated),
      .thermal_saturated(budget.thermal_saturated),
      .pkg_moves_used(budget.pkg_moves_used),
      .rail_moves_used(budget.rail_moves_used),
      .thermal_moves_used(budget.thermal_moves_used),
      .pkg_priced(budget.pkg_priced),
      .rail_priced(budget.rail_priced),
      .thermal_priced(budget.thermal_priced)
  );

  assign target.valid = tgt_valid;
  assign status.targets_valid = tgt_valid;
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      target.level[c]  = tgt_level[c];
      target.budget[c] = tgt_budget[c];
      target.reason[c] = tgt_reason[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Predictor
  // ---------------------------------------------------------------------------

  logic pred_capture;
  logic pred_publish;
  assign pred_capture = (state == ST_PRED_SUM) && (step == STEP_W'(SUM_LATENCY));
  assign pred_publish = (state == ST_PRED_SUM) && step_last && !grant_seen;

  msk_alloc_predictor #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_predictor (
      .clk(clk),
      .rst_n(rst_n),
      .capture(pred_capture),
      .publish(pred_publish),
      .window_total(sum_total),
      .window_rail(sum_rail),
      .commit_total(commit_total),
      .commit_rail(commit_rail),
      .rail_recip(est.rail_recip),
      .pred_valid(budget.pred_valid),
      .pkg_pred_delta(budget.pkg_pred_delta),
      .rail_pred_delta(budget.rail_pred_delta)
  );

endmodule
