// Allocator budget proof harness

module msk_alloc_budget_formal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [NUM_CORES*POWER_W-1:0] proposed_flat,
    input logic [NUM_CORES*POWER_W-1:0] thermal_flat,
    input budget_t grant,
    input logic [NUM_RAILS*BUDGET_W-1:0] rail_flat
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LATENCY = 3 + $clog2(NUM_CORES);
  localparam int unsigned SUM_W = BUDGET_W + 8;

  // Start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  power_t proposed[NUM_CORES];
  power_t thermal[NUM_CORES];
  budget_t rail_budget[NUM_RAILS];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      proposed[c] = proposed_flat[c*POWER_W+:POWER_W];
      thermal[c]  = thermal_flat[c*POWER_W+:POWER_W];
    end
    for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = rail_flat[r*BUDGET_W+:BUDGET_W];
  end

  logic out_valid;
  power_t budget[NUM_CORES];

  msk_alloc_guard #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_proposed(proposed),
      .in_thermal(thermal),
      .in_grant(grant),
      .in_rail_budget(rail_budget),
      .out_valid(out_valid),
      .out_budget(budget)
  );

  // Limits of the same allocation, delayed alongside the guard
  power_t thermal_d[LATENCY][NUM_CORES];
  budget_t grant_d[LATENCY];
  budget_t rail_d[LATENCY][NUM_RAILS];

  always_ff @(posedge clk) begin
    thermal_d[0] <= thermal;
    grant_d[0] <= grant;
    rail_d[0] <= rail_budget;
    for (int s = 1; s < LATENCY; s++) begin
      thermal_d[s] <= thermal_d[s-1];
      grant_d[s] <= grant_d[s-1];
      rail_d[s] <= rail_d[s-1];
    end
  end

  // Sums of the published budgets
  logic [SUM_W-1:0] pkg_total;
  logic [SUM_W-1:0] rail_total[NUM_RAILS];
  logic [NUM_CORES-1:0] thermal_fits;

  always_comb begin
    pkg_total = '0;
    for (int r = 0; r < NUM_RAILS; r++) rail_total[r] = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_total = pkg_total + SUM_W'(budget[c]);
      rail_total[c/PER_RAIL] = rail_total[c/PER_RAIL] + SUM_W'(budget[c]);
      thermal_fits[c] = budget[c] <= thermal_d[LATENCY-1][c];
    end
  end

  logic checking;
  assign checking = rst_n && out_valid;

  always_ff @(posedge clk) begin
    a_pkg_fit : assert (!checking || pkg_total <= SUM_W'(grant_d[LATENCY-1]));
    a_rail0_fit : assert (!checking || rail_total[0] <= SUM_W'(rail_d[LATENCY-1][0]));
    a_rail1_fit :
    assert (!checking || rail_total[NUM_RAILS-1] <= SUM_W'(rail_d[LATENCY-1][NUM_RAILS-1]));
    a_thermal_fit : assert (!checking || &thermal_fits);
  end

endmodule
