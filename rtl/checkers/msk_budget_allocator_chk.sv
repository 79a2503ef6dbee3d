// Budget allocator checker

module msk_budget_allocator_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES   = 64,
    parameter int unsigned NUM_RAILS   = 8,
    parameter int unsigned MAX_LATENCY = 200
) (
    input logic clk,
    input logic rst_n,
    input logic grant_valid,
    input logic alloc_run,
    input logic pred_strobe,
    input logic tgt_valid,
    input level_t tgt_level[NUM_CORES],
    input power_t tgt_budget[NUM_CORES],
    input budget_t grant_l,
    input budget_t rail_budget_l[NUM_RAILS],
    input power_t thermal_l[NUM_CORES],
    input logic [NUM_CORES-1:0] thermal_floored,
    input level_t floor_l[NUM_CORES],
    input level_t ceil_l[NUM_CORES],
    input logic fill_valid,
    input logic [NUM_CORES-1:0] fill_accept,
    input logic [NUM_CORES-1:0] fill_lift,
    input logic [NUM_CORES-1:0] fill_payer,
    input logic scan_start,
    input logic scan_busy,
    input logic trim_valid,
    input logic trim_keep,
    input logic [NUM_CORES-1:0] trim_star,
    input logic [NUM_CORES-1:0] trim_taken,
    input power_t fill_price[NUM_CORES],
    input power_t price_up[NUM_CORES],
    input power_t price_volt[NUM_CORES],
    input power_t final_price[NUM_CORES],
    input logic pass_issue,
    input msk_alloc_pkg::pass_e pass_kind,
    input level_t lvl_commit[NUM_CORES],
    input level_t kcommit[NUM_RAILS]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;

  // Limits of the cycle before, in which the targets were formed
  // A capping result in the cycle in which an allocation publishes latches
  // new limits as its targets come out, so they are checked against these.
  budget_t grant_q;
  budget_t rail_budget_q[NUM_RAILS];
  power_t thermal_q[NUM_CORES];
  level_t floor_q[NUM_CORES];
  level_t ceil_q[NUM_CORES];

  always_ff @(posedge clk) begin
    grant_q <= grant_l;
    rail_budget_q <= rail_budget_l;
    thermal_q <= thermal_l;
    floor_q <= floor_l;
    ceil_q <= ceil_l;
  end

  // Sums and bounds of the published vector
  logic [ BUDGET_W+7:0] pkg_total;
  logic [NUM_RAILS-1:0] rail_fits;
  logic [NUM_CORES-1:0] thermal_fits;
  logic [NUM_CORES-1:0] level_fits;

  always_comb begin
    pkg_total = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_total = pkg_total + (BUDGET_W + 8)'(tgt_budget[c]);
      thermal_fits[c] = tgt_budget[c] <= thermal_q[c];
      level_fits[c] = (tgt_level[c] >= floor_q[c]) && (tgt_level[c] <= ceil_q[c]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [BUDGET_W+7:0] rail_total = '0;
      for (int j = 0; j < PER_RAIL; j++) begin
        rail_total = rail_total + (BUDGET_W + 8)'(tgt_budget[r*PER_RAIL+j]);
      end
      rail_fits[r] = rail_total <= (BUDGET_W + 8)'(rail_budget_q[r]);
    end
  end

  // A rail's lifting cores are taken only behind its payer
  logic [NUM_RAILS-1:0] payer_first;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [PER_RAIL-1:0] taken = fill_accept[r*PER_RAIL+:PER_RAIL];
      payer_first[r] = !(|(taken & fill_lift[r*PER_RAIL+:PER_RAIL])) ||
          (|(taken & fill_payer[r*PER_RAIL+:PER_RAIL]));
    end
  end

  // Prices after a kept trim against the budgets it can change. The
  // accounting is exact when every lowered core costs at most its price
  // before the lowering, which holds whenever prices rise with level.
  // A thermally floored core is exempt from its thermal budget, because a
  // rail with such a core may still be lifted and its floor price alone
  // already exceeds that budget.
  logic [NUM_RAILS-1:0] star_rail;
  logic lowered_only;
  logic [BUDGET_W+7:0] trim_total;
  logic [NUM_RAILS-1:0] trim_rail_fits;
  logic [NUM_CORES-1:0] trim_thermal_fits;

  always_comb begin
    lowered_only = 1'b1;
    trim_total   = '0;
    for (int r = 0; r < NUM_RAILS; r++) star_rail[r] = |trim_star[r*PER_RAIL+:PER_RAIL];
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic power_t lifted_price = fill_price[c];
      if (trim_star[c]) lifted_price = price_up[c];
      else if (star_rail[c/PER_RAIL]) lifted_price = price_volt[c];
      if (trim_taken[c] && final_price[c] > lifted_price) lowered_only = 1'b0;
      trim_total = trim_total + (BUDGET_W + 8)'(final_price[c]);
      trim_thermal_fits[c] = !star_rail[c/PER_RAIL] || thermal_floored[c] ||
          (final_price[c] <= thermal_l[c]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [BUDGET_W+7:0] rail_total = '0;
      for (int j = 0; j < PER_RAIL; j++) begin
        rail_total = rail_total + (BUDGET_W + 8)'(final_price[r*PER_RAIL+j]);
      end
      trim_rail_fits[r] = !star_rail[r] || (rail_total <= (BUDGET_W + 8)'(rail_budget_l[r]));
    end
  end

  // Committed levels of the predictor, one set per run
  // Consecutive issue cycles belong to one run, because a run that stops
  // passes through idle before it starts again.
  level_t commit_q[NUM_CORES];
  logic pred_issue;
  logic pred_issue_q;

  assign pred_issue = pass_issue && (pass_kind == msk_alloc_pkg::PASS_PRED);
  logic commit_held;
  logic [NUM_RAILS-1:0] commit_top;

  always_ff @(posedge clk) begin
    commit_q <= lvl_commit;
    pred_issue_q <= pred_issue;
  end

  always_comb begin
    commit_held = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (commit_q[c] != lvl_commit[c]) commit_held = 1'b0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic level_t top = '0;
      for (int j = 0; j < PER_RAIL; j++) begin
        if (lvl_commit[r*PER_RAIL+j] > top) top = lvl_commit[r*PER_RAIL+j];
      end
      commit_top[r] = kcommit[r] == top;
    end
  end

  // Latency from the capping result
  // Targets that come out in the cycle after a result are those of the
  // allocation before it, so that result is still waiting.
  int unsigned waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (grant_valid) begin
      waited <= 1;
    end else if (tgt_valid && waited != 1) begin
      waited <= 0;
    end else if (waited != 0) begin
      waited <= waited + 1;
    end
  end

  a_target_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |=> !tgt_valid);

  a_pred_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pred_strobe |=> !pred_strobe);

  a_pkg_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgt_valid |-> pkg_total <= (BUDGET_W + 8)'(grant_q));

  a_rail_fit :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &rail_fits);

  a_thermal_fit :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &thermal_fits);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &level_fits);

  a_payer_first :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> &payer_first);

  a_scan_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !scan_busy);

  a_trim_keep_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      trim_valid && trim_keep && lowered_only |->
      (trim_total <= (BUDGET_W + 8)'(grant_l)) && (&trim_rail_fits) && (&trim_thermal_fits));

  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !alloc_run);

  a_pred_one_set :
  assert property (@(posedge clk) disable iff (!rst_n) pred_issue && pred_issue_q |-> commit_held);

  a_pred_rail_top :
  assert property (@(posedge clk) disable iff (!rst_n) pred_issue |-> &commit_top);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= MAX_LATENCY);

endmodule

bind msk_budget_allocator msk_budget_allocator_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant_valid(grant_valid),
    .alloc_run(alloc_run),
    .pred_strobe(pred_strobe),
    .tgt_valid(tgt_valid),
    .tgt_level(tgt_level),
    .tgt_budget(tgt_budget),
    .grant_l(grant_l),
    .rail_budget_l(rail_budget_l),
    .thermal_l(thermal_l),
    .thermal_floored(share_thermal_floored),
    .floor_l(floor_l),
    .ceil_l(ceil_l),
    .fill_valid(fill_valid),
    .fill_accept(fill_accept),
    .fill_lift(fill_lift),
    .fill_payer(fill_payer),
    .scan_start(scan_start),
    .scan_busy(scan_busy),
    .trim_valid(trim_valid),
    .trim_keep(trim_keep),
    .trim_star(trim_star),
    .trim_taken(trim_taken),
    .fill_price(fill_price),
    .price_up(price_up),
    .price_volt(price_volt),
    .final_price(final_price),
    .pass_issue(pass_issue),
    .pass_kind(pass_kind),
    .lvl_commit(lvl_commit),
    .kcommit(kcommit)
);
