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

  localparam int unsigned ACTIVITY_SHIFT = 8;
  localparam int unsigned SUM_W = ACTIVITY_W + ACTIVITY_SHIFT;
  localparam int unsigned COUNT_LOW_W = COUNT_W / 2;
  localparam int unsigned COUNT_HIGH_W = COUNT_W - COUNT_LOW_W;
  localparam int unsigned PART_W = COEF_W + COUNT_HIGH_W;

  count_t count_q;
  logic [PART_W-1:0] product_low;
  logic [PART_W-1:0] product_high;
  logic [SUM_W-1:0] product;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] sum_next;

  // Select this step's count
  always_ff @(posedge clk) begin
    if (select_en) begin
      count_q <= counts[select_core][select_event];
    end
  end

  // Multiply by the shared coefficient in two halves of the count
  always_ff @(posedge clk) begin
    if (multiply_en) begin
      product_low  <= PART_W'(count_q[COUNT_LOW_W-1:0]) * PART_W'(coef);
      product_high <= PART_W'(count_q[COUNT_W-1:COUNT_LOW_W]) * PART_W'(coef);
    end
  end

  // Accumulate over the core's events
  // The first product bypasses the running sum, and the flag selects after
  // the carry chains instead of gating the tree input, because the flag is
  // late and drives every lane.
  assign product = SUM_W'(product_low) + (SUM_W'(product_high) << COUNT_LOW_W);
  assign sum_next = accumulate_first ? product : sum + SUM_W'(product_low) +
      (SUM_W'(product_high) << COUNT_LOW_W);

  always_ff @(posedge clk) begin
    if (accumulate_en) begin
      sum <= sum_next;
      if (accumulate_last) begin
        activity <= sum_next[SUM_W-1:ACTIVITY_SHIFT];
      end
    end
  end

endmodule
