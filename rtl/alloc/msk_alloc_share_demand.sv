// Allocator demand-weighted shares

module msk_alloc_share_demand
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned STEPS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic capture,
    input logic [KEY_W:0] remainder,
    input key_t demand_total,
    input logic [DEMAND_RECIP_W-1:0] demand_recip,
    input logic [DEMAND_SHIFT_W-1:0] demand_shift,
    input power_t demand[NUM_CORES],
    input power_t floor_price[NUM_CORES],
    output power_t limit[NUM_CORES]
);

  localparam int unsigned LANES = NUM_CORES / STEPS;
  localparam int unsigned OPERANDS = 2;
  localparam int unsigned ROW_GROUPS = 2;
  localparam int unsigned ROW_GROUP_W = (DEMAND_RECIP_W + ROW_GROUPS - 1) / ROW_GROUPS;
  localparam int unsigned KEY_SLICES = 3;
  localparam int unsigned KEY_SLICE_W = (KEY_W + KEY_SLICES - 1) / KEY_SLICES;
  localparam int unsigned KEY_PRODUCT_W = KEY_W + DEMAND_RECIP_W;
  localparam int unsigned RHO_W = DEMAND_RECIP_W;
  localparam int unsigned RHO_FRAC = 16;
  localparam int unsigned SHARE_PRODUCT_W = POWER_W + RHO_W;
  localparam int unsigned LIMIT_ROWS = RHO_W + 1;
  localparam int unsigned PHASES = STEPS + 4;

  // Step the phases after the capture
  logic [PHASES:1] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= {phase[PHASES-1:1], capture};
    end
  end

  // Latch the remainder and the total demand as the two operands (0 and 1),
  // and the reciprocal. Each group of product rows reads its own copy of an
  // operand, and each slice of an operand its own copy of the reciprocal, so
  // that no register bit drives more than about ten loads. The copies are
  // kept apart, because synthesis joins equal registers. A negative remainder
  // clears the scaled product, not the copies, to keep its sign off them.
  (* keep *) key_t operand[OPERANDS][ROW_GROUPS];
  (* keep *) logic [DEMAND_RECIP_W-1:0] recip[OPERANDS][KEY_SLICES];
  logic [DEMAND_SHIFT_W-1:0] shift_q;
  logic [1:0] negative;

  always_ff @(posedge clk) begin
    if (capture) begin
      for (int g = 0; g < ROW_GROUPS; g++) begin
        operand[0][g] <= remainder[KEY_W-1:0];
        operand[1][g] <= demand_total;
      end
      negative[0] <= remainder[KEY_W];
      for (int o = 0; o < OPERANDS; o++) begin
        for (int s = 0; s < KEY_SLICES; s++) recip[o][s] <= demand_recip;
      end
      shift_q <= demand_shift;
    end
  end

  // Multiply both operands by the reciprocal, one row for each reciprocal
  // bit, and reduce the rows to two
  logic [KEY_PRODUCT_W-1:0] product_sum[OPERANDS];
  logic [KEY_PRODUCT_W-1:0] product_carry[OPERANDS];
  logic excess_smaller;

  for (genvar o = 0; o < OPERANDS; o++) begin : g_operand
    logic [DEMAND_RECIP_W-1:0][KEY_PRODUCT_W-1:0] row;
    logic [KEY_PRODUCT_W-1:0] row_sum;
    logic [KEY_PRODUCT_W-1:0] row_carry;

    for (genvar b = 0; b < DEMAND_RECIP_W; b++) begin : g_row
      logic [KEY_W-1:0] masked;

      for (genvar k = 0; k < KEY_W; k++) begin : g_bit
        assign masked[k] = operand[o][b/ROW_GROUP_W][k] & recip[o][k/KEY_SLICE_W][b];
      end

      assign row[b] = KEY_PRODUCT_W'(masked) << b;
    end

    msk_csa_tree #(
        .ROWS (DEMAND_RECIP_W),
        .WIDTH(KEY_PRODUCT_W)
    ) u_csa (
        .rows (row),
        .sum  (row_sum),
        .carry(row_carry)
    );

    always_ff @(posedge clk) begin
      product_sum[o]   <= row_sum;
      product_carry[o] <= row_carry;
    end
  end

  always_ff @(posedge clk) begin
    excess_smaller <= operand[0][0] < operand[1][0];
    negative[1] <= negative[0];
  end

  // Keep the smaller product, or 0 for a negative remainder, and add its
  // lower half. The upper half is added in the next stage, with the shift,
  // because the synthesized adders ripple and the whole sum misses the cycle
  // at the slow corner.
  localparam int unsigned LOW_W = KEY_PRODUCT_W / 2;
  localparam int unsigned HIGH_W = KEY_PRODUCT_W - LOW_W;

  logic [KEY_PRODUCT_W-1:0] smaller_sum;
  logic [KEY_PRODUCT_W-1:0] smaller_carry;
  logic [LOW_W:0] scaled_low;
  logic [HIGH_W-1:0] high_sum;
  logic [HIGH_W-1:0] high_carry;

  always_comb begin
    if (negative[1]) begin
      smaller_sum   = '0;
      smaller_carry = '0;
    end else begin
      smaller_sum   = excess_smaller ? product_sum[0] : product_sum[1];
      smaller_carry = excess_smaller ? product_carry[0] : product_carry[1];
    end
  end

  always_ff @(posedge clk) begin
    scaled_low <= {1'b0, smaller_sum[LOW_W-1:0]} + {1'b0, smaller_carry[LOW_W-1:0]};
    high_sum   <= smaller_sum[KEY_PRODUCT_W-1:LOW_W];
    high_carry <= smaller_carry[KEY_PRODUCT_W-1:LOW_W];
  end

  // Add the upper half and scale to rho, one copy for each lane
  logic [KEY_PRODUCT_W-1:0] scaled;
  (* keep *) logic [RHO_W-1:0] rho[LANES];

  assign scaled = {high_sum + high_carry + HIGH_W'(scaled_low[LOW_W]), scaled_low[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) rho[k] <= RHO_W'(scaled >> (int'(shift_q) + 1));
  end

  // Select one block of demands per step
  power_t lane_value[LANES];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      automatic power_t value = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+3]) value = value | demand[i*LANES+k];
      end
      lane_value[k] <= value;
    end
  end

  // Multiply the block by rho, one row for each bit of rho, add the block's
  // floor prices above rho's fraction and reduce the rows to two
  power_t lane_floor[LANES];
  logic [SHARE_PRODUCT_W-1:0] lane_sum[LANES];
  logic [SHARE_PRODUCT_W-1:0] lane_carry[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_floor[k] = '0;
      for (int i = 0; i < STEPS; i++) begin
        if (phase[i+4]) lane_floor[k] = lane_floor[k] | floor_price[i*LANES+k];
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic [LIMIT_ROWS-1:0][SHARE_PRODUCT_W-1:0] row;
    logic [SHARE_PRODUCT_W-1:0] row_sum;
    logic [SHARE_PRODUCT_W-1:0] row_carry;

    for (genvar b = 0; b < RHO_W; b++) begin : g_row
      assign row[b] = SHARE_PRODUCT_W'(lane_value[k] & {POWER_W{rho[k][b]}}) << b;
    end

    assign row[LIMIT_ROWS-1] = SHARE_PRODUCT_W'(lane_floor[k]) << RHO_FRAC;

    msk_csa_tree #(
        .ROWS (LIMIT_ROWS),
        .WIDTH(SHARE_PRODUCT_W)
    ) u_csa (
        .rows (row),
        .sum  (row_sum),
        .carry(row_carry)
    );

    always_ff @(posedge clk) begin
      lane_sum[k]   <= row_sum;
      lane_carry[k] <= row_carry;
    end
  end

  // Add the rows, drop rho's fraction and write the block's limits
  logic [SHARE_PRODUCT_W-1:0] lane_total[LANES];
  // verilator lint_off UNUSEDSIGNAL
  logic [LANES-1:0] lane_carry_out;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar k = 0; k < LANES; k++) begin : g_lane_add
    msk_select_add #(
        .WIDTH(SHARE_PRODUCT_W),
        .SEGMENTS(2)
    ) u_add (
        .left(lane_sum[k]),
        .right(lane_carry[k]),
        .carry_in(1'b0),
        .sum(lane_total[k]),
        .carry_out(lane_carry_out[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STEPS; i++) begin
      if (phase[i+5]) begin
        for (int k = 0; k < LANES; k++) begin
          automatic logic [POWER_W:0] total = (POWER_W + 1)'(lane_total[k] >> RHO_FRAC);
          limit[i*LANES+k] <= total[POWER_W] ? '1 : total[POWER_W-1:0];
        end
      end
    end
  end

endmodule
