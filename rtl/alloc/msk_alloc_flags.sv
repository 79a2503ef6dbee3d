// Allocator budgets, reasons and saturation flags

module msk_alloc_flags
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W,
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W
) (
    input logic clk,
    input logic sat_capture,
    input level_t final_level[NUM_CORES],
    input power_t final_price[NUM_CORES],
    input power_t start_price[NUM_CORES],
    input power_t core_budget[NUM_CORES],
    input limit_e binding[NUM_CORES],
    input level_t ceil_level[NUM_CORES],
    input level_t floor_level[NUM_CORES],
    input power_t thermal[NUM_CORES],
    input budget_t grant,
    input budget_t rail_budget[NUM_RAILS],
    input logic [PKG_SUM_W-1:0] final_total,
    input logic [RAIL_SUM_W-1:0] final_rail[NUM_RAILS],
    output power_t proposed[NUM_CORES],
    output limit_e final_reason[NUM_CORES],
    output logic pkg_saturated,
    output logic [NUM_RAILS-1:0] rail_saturated,
    output logic [NUM_CORES-1:0] thermal_saturated,
    output logic [PKG_SUM_W-1:0] pkg_priced,
    output logic [RAIL_SUM_W-1:0] rail_priced[NUM_RAILS]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;

  // Raise each budget by its price rise since the fill round, then clip to
  // the price. Each step is one carry-select add whose top bit picks the
  // result, so no compare runs beside the add.
  power_t rise[NUM_CORES];
  power_t raised[NUM_CORES];
  logic [POWER_W:0] change[NUM_CORES];
  logic [POWER_W:0] raise_sum[NUM_CORES];
  logic [POWER_W:0] over[NUM_CORES];

  // The carries out of the modulo sums are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] sum_carry[NUM_CORES];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_budget
    msk_select_add #(
        .WIDTH(POWER_W + 1),
        .SEGMENTS(2)
    ) u_change (
        .left({1'b0, final_price[c]}),
        .right({1'b1, ~start_price[c]}),
        .carry_in(1'b1),
        .sum(change[c]),
        .carry_out(sum_carry[c][0])
    );

    msk_select_add #(
        .WIDTH(POWER_W + 1),
        .SEGMENTS(2)
    ) u_raise (
        .left({1'b0, core_budget[c]}),
        .right({1'b0, rise[c]}),
        .carry_in(1'b0),
        .sum(raise_sum[c]),
        .carry_out(sum_carry[c][1])
    );

    msk_select_add #(
        .WIDTH(POWER_W + 1),
        .SEGMENTS(2)
    ) u_over (
        .left({1'b0, final_price[c]}),
        .right({1'b1, ~raised[c]}),
        .carry_in(1'b1),
        .sum(over[c]),
        .carry_out(sum_carry[c][2])
    );
  end

  // A negative change is no rise, a sum past the 24 bits saturates, and a
  // negative excess of the price over the raised budget takes the price
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rise[c] <= change[c][POWER_W] ? '0 : change[c][POWER_W-1:0];
      raised[c] <= raise_sum[c][POWER_W] ? '1 : raise_sum[c][POWER_W-1:0];
      proposed[c] <= over[c][POWER_W] ? final_price[c] : raised[c];
    end
  end

  // Give each core its reason. A core priced at wake activity is full only at
  // its ceiling, because its raw activity falls with its level.
  logic [NUM_CORES-1:0] full;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic logic at_ceiling = final_level[c] == ceil_level[c];
      full[c] <= at_ceiling;
      thermal_saturated[c] <= at_ceiling && (final_price[c] <= thermal[c]);
      if (final_level[c] == ceil_level[c]) begin
        final_reason[c] <= LIMIT_NONE;
      end else if (final_level[c] == floor_level[c] && final_price[c] > core_budget[c]) begin
        final_reason[c] <= LIMIT_FLOOR;
      end else begin
        final_reason[c] <= binding[c];
      end
    end
  end

  // Check saturation against the final prices
  always_ff @(posedge clk) begin
    if (sat_capture) begin
      pkg_saturated <= (&full) && (BUDGET_W'(final_total) <= grant);
      pkg_priced <= final_total;
      rail_priced <= final_rail;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_saturated[r] <= (&full[r*PER_RAIL+:PER_RAIL]) &&
            (BUDGET_W'(final_rail[r]) <= rail_budget[r]);
      end
    end
  end

endmodule
