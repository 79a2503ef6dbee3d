// Allocator output budget guard

module msk_alloc_guard
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input power_t in_proposed[NUM_CORES],
    input power_t in_thermal[NUM_CORES],
    input budget_t in_grant,
    input budget_t in_rail_budget[NUM_RAILS],

    output logic   out_valid,
    output power_t out_budget[NUM_CORES]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned SUM_LATENCY = $clog2(NUM_CORES);
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned PKG_SUM_W = POWER_W + CORE_W;
  localparam int unsigned DELAY = SUM_LATENCY + 1;

  // Clamp to the thermal budget and take each rail's equal slice
  power_t clamped[DELAY][NUM_CORES];
  budget_t slice[NUM_RAILS];
  power_t thermal[NUM_CORES];
  budget_t grant[DELAY];
  budget_t rail_budget[DELAY][NUM_RAILS];
  logic [DELAY-1:0] valid;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      clamped[0][c] <= (in_proposed[c] < in_thermal[c]) ? in_proposed[c] : in_thermal[c];
      thermal[c] <= in_thermal[c];
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic budget_t pkg_slice = in_grant >> CORE_W;
      automatic budget_t rail_slice = in_rail_budget[r] >> LOCAL_W;
      slice[r] <= (pkg_slice < rail_slice) ? pkg_slice : rail_slice;
    end
    grant[0] <= in_grant;
    rail_budget[0] <= in_rail_budget;
    for (int s = 1; s < DELAY; s++) begin
      clamped[s] <= clamped[s-1];
      grant[s] <= grant[s-1];
      rail_budget[s] <= rail_budget[s-1];
    end
  end

  // Form the fallback share a stage later
  power_t fallback[1:DELAY-1][NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic budget_t rail_slice = slice[c/PER_RAIL];
      fallback[1][c] <= (rail_slice < BUDGET_W'(thermal[c])) ? POWER_W'(rail_slice) : thermal[c];
    end
    for (int s = 2; s < DELAY; s++) fallback[s] <= fallback[s-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[DELAY-2:0], in_valid};
    end
  end

  // The checks take the rail sums aligned with the package sum
  // verilator lint_off UNUSEDSIGNAL
  logic [RAIL_SUM_W-1:0] rail_lead[NUM_RAILS];
  // verilator lint_on UNUSEDSIGNAL

  // Sum the clamped budgets
  logic [RAIL_SUM_W-1:0] rail_sum [NUM_RAILS];
  logic [ PKG_SUM_W-1:0] pkg_sum;

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_sum (
      .clk(clk),
      .in_value(clamped[0]),
      .rail_sum(rail_sum),
      .rail_lead(rail_lead),
      .total(pkg_sum)
  );

  // Check every scope
  logic check_valid;
  logic pkg_ok;
  logic [NUM_RAILS-1:0] rail_ok;
  power_t check_clamped[NUM_CORES];
  power_t check_fallback[NUM_CORES];

  always_ff @(posedge clk) begin
    pkg_ok <= (BUDGET_W + 1)'(pkg_sum) <= (BUDGET_W + 1)'(grant[DELAY-1]);
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_ok[r] <= (BUDGET_W + 1)'(rail_sum[r]) <= (BUDGET_W + 1)'(rail_budget[DELAY-1][r]);
    end
    check_clamped  <= clamped[DELAY-1];
    check_fallback <= fallback[DELAY-1];
  end

  // Fall back to the equal slice where a scope does not fit
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (pkg_ok && rail_ok[c/PER_RAIL]) begin
        out_budget[c] <= check_clamped[c];
      end else begin
        out_budget[c] <= (check_fallback[c] < check_clamped[c]) ? check_fallback[c] : check_clamped[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      check_valid <= valid[DELAY-1];
      out_valid   <= check_valid;
    end
  end

endmodule
