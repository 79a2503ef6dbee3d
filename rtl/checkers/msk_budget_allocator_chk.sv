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
    input logic alloc_busy,
    input logic pred_strobe,
    input logic tgt_valid,
    input level_t tgt_level[NUM_CORES],
    input power_t tgt_budget[NUM_CORES],
    input budget_t grant_l,
    input budget_t rail_budget_l[NUM_RAILS],
    input power_t thermal_l[NUM_CORES],
    input level_t floor_l[NUM_CORES],
    input level_t ceil_l[NUM_CORES],
    input logic fill_valid,
    input logic [NUM_CORES-1:0] fill_accept,
    input logic [NUM_CORES-1:0] fill_lift
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;

  // Sums and bounds of the published vector
  logic [ BUDGET_W+7:0] pkg_total;
  logic [NUM_RAILS-1:0] rail_fits;
  logic [NUM_CORES-1:0] thermal_fits;
  logic [NUM_CORES-1:0] level_fits;

  always_comb begin
    pkg_total = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_total = pkg_total + (BUDGET_W + 8)'(tgt_budget[c]);
      thermal_fits[c] = tgt_budget[c] <= thermal_l[c];
      level_fits[c] = (tgt_level[c] >= floor_l[c]) && (tgt_level[c] <= ceil_l[c]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [BUDGET_W+7:0] rail_total = '0;
      for (int j = 0; j < PER_RAIL; j++) begin
        rail_total = rail_total + (BUDGET_W + 8)'(tgt_budget[r*PER_RAIL+j]);
      end
      rail_fits[r] = rail_total <= (BUDGET_W + 8)'(rail_budget_l[r]);
    end
  end

  // Check that a lift is the only raise of its rail
  logic [NUM_RAILS-1:0] lift_alone;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [PER_RAIL-1:0] taken = fill_accept[r*PER_RAIL+:PER_RAIL];
      lift_alone[r] = !(|(taken & fill_lift[r*PER_RAIL+:PER_RAIL])) || $onehot(taken);
    end
  end

  // Latency from the capping result
  int unsigned waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (grant_valid) begin
      waited <= 1;
    end else if (tgt_valid) begin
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
      tgt_valid |-> pkg_total <= (BUDGET_W + 8)'(grant_l));

  a_rail_fit :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &rail_fits);

  a_thermal_fit :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &thermal_fits);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_valid |-> &level_fits);

  a_lift_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> &lift_alone);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !alloc_busy);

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
    .alloc_busy(alloc_busy),
    .pred_strobe(pred_strobe),
    .tgt_valid(tgt_valid),
    .tgt_level(tgt_level),
    .tgt_budget(tgt_budget),
    .grant_l(grant_l),
    .rail_budget_l(rail_budget_l),
    .thermal_l(thermal_l),
    .floor_l(floor_l),
    .ceil_l(ceil_l),
    .fill_valid(fill_valid),
    .fill_accept(fill_accept),
    .fill_lift(fill_lift)
);
