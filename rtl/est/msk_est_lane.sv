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
  logic [2:0][SUM_W-1:0] terms;
  logic [SUM_W-1:0] sum_row;
  logic [SUM_W-1:0] carry_row;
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
  // The sum restarts from zero after a core's last event and while the lane
  // is idle, so that no select sits in front of the adder.
  assign terms = {sum, SUM_W'(product_low), SUM_W'(product_high) << COUNT_LOW_W};

  msk_csa_tree #(
      .ROWS (3),
      .WIDTH(SUM_W)
  ) u_tree (
      .rows (terms),
      .sum  (sum_row),
      .carry(carry_row)
  );

  msk_est_split_add #(
      .WIDTH(SUM_W)
  ) u_add (
      .left (sum_row),
      .right(carry_row),
      .sum  (sum_next)
  );

  always_ff @(posedge clk) begin
    if (accumulate_en && !accumulate_last) begin
      sum <= sum_next;
    end else begin
      sum <= '0;
    end
    if (accumulate_en && accumulate_last) begin
      activity <= sum_next[SUM_W-1:ACTIVITY_SHIFT];
    end
  end

endmodule
