// Activity multiply lane

module msk_est_lane
  import msk_pkg::*;
#(
    parameter int unsigned CORES_PER_LANE = 8,
    parameter int unsigned NUM_EVENTS = 16,
    localparam int unsigned LANE_CORE_W = (CORES_PER_LANE > 1) ? $clog2(CORES_PER_LANE) : 1,
    localparam int unsigned EVENT_IDX_W = (NUM_EVENTS > 1) ? $clog2(NUM_EVENTS) : 1
) (
    input logic clk,

    input count_t [CORES_PER_LANE-1:0][NUM_EVENTS-1:0] counts,

    input logic select_en,
    input logic [LANE_CORE_W-1:0] select_core,
    input logic [EVENT_IDX_W-1:0] select_event,

    input logic  multiply_en,
    input coef_t coef,

    input logic accumulate_en,
    input logic accumulate_first,
    input logic accumulate_last,

    output activity_t activity
);

  localparam int unsigned PRODUCT_W = COEF_W + COUNT_W;
  localparam int unsigned ACTIVITY_SHIFT = 8;
  localparam int unsigned SUM_W = ACTIVITY_W + ACTIVITY_SHIFT;

  count_t count_q;
  logic [PRODUCT_W-1:0] product;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] sum_next;

  // Select this step's count
  always_ff @(posedge clk) begin
    if (select_en) begin
      count_q <= counts[select_core][select_event];
    end
  end

  // Multiply by the shared coefficient
  always_ff @(posedge clk) begin
    if (multiply_en) begin
      product <= PRODUCT_W'(count_q) * PRODUCT_W'(coef);
    end
  end

  // Accumulate over the core's events
  // The first product bypasses the adder, so the flag selects after the
  // carry chain instead of gating its input.
  assign sum_next = accumulate_first ? SUM_W'(product) : sum + SUM_W'(product);

  always_ff @(posedge clk) begin
    if (accumulate_en) begin
      sum <= sum_next;
      if (accumulate_last) begin
        activity <= sum_next[SUM_W-1:ACTIVITY_SHIFT];
      end
    end
  end

endmodule
