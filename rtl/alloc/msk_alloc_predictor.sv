// Allocator predictor deltas

module msk_alloc_predictor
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
    input logic rst_n,
    input logic capture,
    input logic publish,
    input logic [PKG_SUM_W-1:0] window_total,
    input logic [RAIL_SUM_W-1:0] window_rail[NUM_RAILS],
    input logic [PKG_SUM_W-1:0] commit_total,
    input logic [RAIL_SUM_W-1:0] commit_rail[NUM_RAILS],
    input recip_t [NUM_RAILS-1:0] rail_recip,
    output logic pred_valid,
    output logic signed [PKG_POWER_W:0] pkg_pred_delta,
    output logic signed [RAIL_CURRENT_W:0] rail_pred_delta[NUM_RAILS]
);

  localparam int unsigned MAG_W = RAIL_SUM_W;
  localparam int unsigned FULL_W = MAG_W + RECIP_W;

  // Take the differences of the two sums
  logic signed [PKG_POWER_W:0] commit_power;
  logic signed [PKG_POWER_W:0] window_power;
  logic signed [PKG_POWER_W:0] pkg_delta;
  logic signed [RAIL_SUM_W:0] rail_delta[NUM_RAILS];
  assign commit_power = {1'b0, PKG_POWER_W'(commit_total)};
  assign window_power = {1'b0, PKG_POWER_W'(window_total)};

  always_ff @(posedge clk) begin
    if (capture) begin
      pkg_delta <= commit_power - window_power;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_delta[r] <= $signed({1'b0, commit_rail[r]}) - $signed({1'b0, window_rail[r]});
      end
    end
  end

  // Convert each rail's power to current
  // The product is reduced to a sum and a carry row in one stage, and the two
  // rows are added by a carry-select adder in the next.
  localparam int unsigned ADD_SEGMENTS = 4;
  localparam int unsigned AMPS_W = FULL_W - RECIP_FRAC;

  logic [NUM_RAILS-1:0] negative[4];
  logic [MAG_W-1:0] magnitude[NUM_RAILS];
  recip_t recip_copy[NUM_RAILS];
  logic [FULL_W-1:0] product_sum[NUM_RAILS];
  logic [FULL_W-1:0] product_carry[NUM_RAILS];
  logic [FULL_W-1:0] row_sum[NUM_RAILS];
  logic [FULL_W-1:0] row_carry[NUM_RAILS];
  // The fraction bits below the current and the carry out of the exact
  // product are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [FULL_W-1:0] product_next[NUM_RAILS];
  logic [NUM_RAILS-1:0] product_carry_out;
  // verilator lint_on UNUSEDSIGNAL
  logic [AMPS_W-1:0] product[NUM_RAILS];
  logic [RAIL_CURRENT_W-1:0] amps[NUM_RAILS];

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    msk_csa_multiply #(
        .LEFT_W(MAG_W),
        .RIGHT_W(RECIP_W),
        .PRODUCT_W(FULL_W)
    ) u_multiply (
        .left(magnitude[r]),
        .right(recip_copy[r]),
        .sum(row_sum[r]),
        .carry(row_carry[r])
    );

    msk_select_add #(
        .WIDTH(FULL_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_add (
        .left(product_sum[r]),
        .right(product_carry[r]),
        .carry_in(1'b0),
        .sum(product_next[r]),
        .carry_out(product_carry_out[r])
    );
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      negative[0][r] <= rail_delta[r][RAIL_SUM_W];
      magnitude[r] <= rail_delta[r][RAIL_SUM_W] ? MAG_W'(-rail_delta[r]) : MAG_W'(rail_delta[r]);

      // Copy the reciprocal beside its products, because the bank's register
      // drives every consumer. The bank holds it from one commit to the next.
      recip_copy[r] <= rail_recip[r];

      // Reduce the product rows
      negative[1][r] <= negative[0][r];
      product_sum[r] <= row_sum[r];
      product_carry[r] <= row_carry[r];

      // Add the two rows
      negative[2][r] <= negative[1][r];
      product[r] <= product_next[r][FULL_W-1:RECIP_FRAC];

      // Saturate to the current width
      negative[3][r] <= negative[2][r];
      amps[r] <= (|product[r][AMPS_W-1:RAIL_CURRENT_W]) ? {RAIL_CURRENT_W{1'b1}} :
          product[r][RAIL_CURRENT_W-1:0];
    end
  end

  // Publish the deltas
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_valid <= 1'b0;
      pkg_pred_delta <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_pred_delta[r] <= '0;
    end else begin
      pred_valid <= publish;
      if (publish) begin
        pkg_pred_delta <= pkg_delta;
        for (int r = 0; r < NUM_RAILS; r++) begin
          rail_pred_delta[r] <= negative[3][r] ? -$signed({1'b0, amps[r]}) :
              $signed({1'b0, amps[r]});
        end
      end
    end
  end

endmodule
