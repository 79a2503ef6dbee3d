// Allocator demand-weighted shares

module msk_alloc_share_demand
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned STEPS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input key_t excess,
    input key_t demand_total,
    input logic [DEMAND_RECIP_W-1:0] demand_recip,
    input logic [DEMAND_SHIFT_W-1:0] demand_shift,
    input power_t demand[NUM_CORES],
    input power_t floor_price[NUM_CORES],
    output power_t limit[NUM_CORES]
);

  localparam int unsigned LANES = NUM_CORES / STEPS;
  localparam int unsigned RHO_W = DEMAND_RECIP_W;
  localparam int unsigned RHO_FRAC = 16;
  localparam int unsigned KEY_PRODUCT_W = KEY_W + DEMAND_RECIP_W;
  localparam int unsigned SHARE_PRODUCT_W = POWER_W + RHO_W;
  localparam int unsigned LIMIT_ROWS = 3;
  localparam int unsigned ADD_SEGMENTS = 4;
  localparam int unsigned PHASES = STEPS + 3;

  // Step the phases after the start
  logic [PHASES:1] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= {phase[PHASES-1:1], start};
    end
  end

  // Multiply both the remainder and the total demand by the reciprocal into
  // a sum and a carry row each
  logic [KEY_PRODUCT_W-1:0] excess_row_sum;
  logic [KEY_PRODUCT_W-1:0] excess_row_carry;
  logic [KEY_PRODUCT_W-1:0] total_row_sum;
  logic [KEY_PRODUCT_W-1:0] total_row_carry;
  logic [KEY_PRODUCT_W-1:0] excess_sum;
  logic [KEY_PRODUCT_W-1:0] excess_carry;
  logic [KEY_PRODUCT_W-1:0] total_sum;
  logic [KEY_PRODUCT_W-1:0] total_carry;
  logic excess_smaller;

  msk_csa_multiply #(
      .LEFT_W(KEY_W),
      .RIGHT_W(DEMAND_RECIP_W),
      .PRODUCT_W(KEY_PRODUCT_W)
  ) u_excess_multiply (
      .left(excess),
      .right(demand_recip),
      .sum(excess_row_sum),
      .carry(excess_row_carry)
  );

  msk_csa_multiply #(
      .LEFT_W(KEY_W),
      .RIGHT_W(DEMAND_RECIP_W),
      .PRODUCT_W(KEY_PRODUCT_W)
  ) u_total_multiply (
      .left(demand_total),
      .right(demand_recip),
      .sum(total_row_sum),
      .carry(total_row_carry)
  );

  always_ff @(posedge clk) begin
    excess_sum <= excess_row_sum;
    excess_carry <= excess_row_carry;
    total_sum <= total_row_sum;
    total_carry <= total_row_carry;
    excess_smaller <= excess < demand_total;
  end

  // Add up both products and keep the smaller one
  // Each pair is added in two halves side by side and the upper half picked
  // by the lower carry, because the synthesized adders ripple. With two
  // adder instances here, synthesis moved the select in front of one shared
  // carry chain.
  localparam int unsigned LOW_W = KEY_PRODUCT_W / 2;

  logic [KEY_PRODUCT_W-1:0] excess_scaled;
  logic [KEY_PRODUCT_W-1:0] total_scaled;
  logic [KEY_PRODUCT_W-1:0] scaled;

  function automatic logic [KEY_PRODUCT_W-1:0] split_add(logic [KEY_PRODUCT_W-1:0] left,
                                                         logic [KEY_PRODUCT_W-1:0] right);
    logic [LOW_W:0] low;
    logic [KEY_PRODUCT_W-LOW_W-1:0] high_zero;
    logic [KEY_PRODUCT_W-LOW_W-1:0] high_one;
    low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
    high_zero = left[KEY_PRODUCT_W-1:LOW_W] + right[KEY_PRODUCT_W-1:LOW_W];
    high_one = left[KEY_PRODUCT_W-1:LOW_W] + right[KEY_PRODUCT_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_one : high_zero, low[LOW_W-1:0]};
  endfunction

  assign excess_scaled = split_add(excess_sum, excess_carry);
  assign total_scaled  = split_add(total_sum, total_carry);

  always_ff @(posedge clk) begin
    scaled <= excess_smaller ? excess_scaled : total_scaled;
  end

  // Scale to rho
  logic [RHO_W-1:0] rho;

  always_ff @(posedge clk) begin
    rho <= RHO_W'(scaled >> (int'(demand_shift) + 1));
  end

  // Select one block of demands per step
  power_t lane_value[LANES];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      automatic power_t value = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+2]) value = value | demand[i*LANES+k];
      end
      lane_value[k] <= value;
    end
  end

  // Multiply the block by rho into a sum and a carry row
  logic [SHARE_PRODUCT_W-1:0] lane_product_sum[LANES];
  logic [SHARE_PRODUCT_W-1:0] lane_product_carry[LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_multiply
    logic [SHARE_PRODUCT_W-1:0] row_sum;
    logic [SHARE_PRODUCT_W-1:0] row_carry;

    msk_csa_multiply #(
        .LEFT_W(POWER_W),
        .RIGHT_W(RHO_W),
        .PRODUCT_W(SHARE_PRODUCT_W)
    ) u_multiply (
        .left(lane_value[k]),
        .right(rho),
        .sum(row_sum),
        .carry(row_carry)
    );

    always_ff @(posedge clk) begin
      lane_product_sum[k] <= row_sum;
      lane_product_carry[k] <= row_carry;
    end
  end

  // Add the product to the block's floor prices, dropping rho's fraction
  power_t lane_floor[LANES];
  logic [POWER_W:0] lane_total[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_floor[k] = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+4]) lane_floor[k] = lane_floor[k] | floor_price[i*LANES+k];
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic [LIMIT_ROWS-1:0][SHARE_PRODUCT_W-1:0] rows;
    logic [SHARE_PRODUCT_W-1:0] row_sum;
    logic [SHARE_PRODUCT_W-1:0] row_carry;

    // The fraction bits and the carry out are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [SHARE_PRODUCT_W-1:0] total;
    logic carry_out;
    // verilator lint_on UNUSEDSIGNAL

    assign rows[0] = lane_product_sum[k];
    assign rows[1] = lane_product_carry[k];
    assign rows[2] = SHARE_PRODUCT_W'(lane_floor[k]) << RHO_FRAC;

    msk_csa_tree #(
        .ROWS (LIMIT_ROWS),
        .WIDTH(SHARE_PRODUCT_W)
    ) u_csa (
        .rows (rows),
        .sum  (row_sum),
        .carry(row_carry)
    );

    msk_select_add #(
        .WIDTH(SHARE_PRODUCT_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_add (
        .left(row_sum),
        .right(row_carry),
        .carry_in(1'b0),
        .sum(total),
        .carry_out(carry_out)
    );

    assign lane_total[k] = (POWER_W + 1)'(total >> RHO_FRAC);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STEPS; i++) begin
      if (phase[i+4]) begin
        for (int k = 0; k < LANES; k++) begin
          limit[i*LANES+k] <= lane_total[k][POWER_W] ? '1 : lane_total[k][POWER_W-1:0];
        end
      end
    end
  end

endmodule
