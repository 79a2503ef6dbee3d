// Rail state update

module msk_rail_update
  import msk_pkg::*;
#(
    parameter int unsigned RAIL_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [RAIL_W-1:0] in_rail,
    input logic signed [RM_STATE_W-1:0] in_voltage,
    input logic signed [RM_STATE_W-1:0] in_current,
    input rail_current_t in_load,
    input vrail_t in_setpoint,
    input logic signed [VDIFF_W-1:0] in_setpoint_delta,
    input vrail_t in_setpoint_now,
    input logic in_enable,
    input rm_coef_t [RM_TERMS-1:0] in_coef,

    output logic out_valid,
    output logic [RAIL_W-1:0] out_rail,
    output logic signed [RM_STATE_W-1:0] out_voltage,
    output logic signed [RM_STATE_W-1:0] out_current,
    output logic out_overflow,
    output vrail_t out_setpoint_now
);

  localparam int unsigned STATES = 2;
  localparam int unsigned STATE_V = 0;
  localparam int unsigned STATE_I = 1;
  localparam int unsigned HALF_W = RM_COEF_W / 2;
  localparam int unsigned MUL_W = 18;
  localparam int unsigned PART_W = 2 * MUL_W;
  localparam int unsigned PARTS = 16;
  localparam int unsigned ROWS = 2 * PARTS + 1;
  localparam int unsigned SUM_W = 65;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned HIGH_SEGMENT_W = 11;
  localparam int unsigned QUOTIENT_W = SUM_W - RM_COEF_FRAC;
  localparam int unsigned LOAD_SHIFT = 4;

  // Place of each partial product in the exact sum, in the order built below
  localparam int unsigned PART_SHIFT[PARTS] = '{
      2 * HALF_W,
      HALF_W,
      HALF_W,
      0,
      2 * HALF_W,
      HALF_W,
      HALF_W,
      0,
      2 * HALF_W + LOAD_SHIFT,
      HALF_W + LOAD_SHIFT,
      HALF_W + LOAD_SHIFT,
      LOAD_SHIFT,
      HALF_W + RM_VGUARD,
      RM_VGUARD,
      HALF_W + RM_VGUARD,
      RM_VGUARD
  };

  // Sum of the constants that the carry-save products leave out
  function automatic logic [SUM_W-1:0] product_offset();
    logic [SUM_W-1:0] offset;
    logic [SUM_W-1:0] each;
    each   = (SUM_W'(1) << MUL_W) - (SUM_W'(1) << (PART_W - 1));
    offset = '0;
    for (int part = 0; part < PARTS; part++) begin
      offset = offset + (each << PART_SHIFT[part]);
    end
    return offset;
  endfunction

  localparam logic [SUM_W-1:0] PRODUCT_OFFSET = product_offset();

  typedef logic signed [MUL_W-1:0] operand_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;
  typedef logic signed [RM_STATE_W-1:0] state_t;

  // The bits above the state's sign bit must all equal it
  function automatic logic fits(logic [QUOTIENT_W-RM_STATE_W:0] top);
    return top == '0 || top == '1;
  endfunction

  function automatic state_t saturate(quotient_t value);
    if (fits(value[QUOTIENT_W-1:RM_STATE_W-1])) begin
      return value[RM_STATE_W-1:0];
    end
    return value[QUOTIENT_W-1] ? {1'b1, {(RM_STATE_W - 1) {1'b0}}} : {1'b0, {(RM_STATE_W - 1) {1'b1}}};
  endfunction

  // Valid bits, the only registers here with a reset
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;
  logic s5_valid;

  logic [RAIL_W-1:0] s2_rail;
  logic [RAIL_W-1:0] s3_rail;
  logic [RAIL_W-1:0] s4_rail;
  logic [RAIL_W-1:0] s5_rail;
  logic s2_enable;
  logic s3_enable;
  logic s4_enable;
  logic s5_enable;
  vrail_t s2_setpoint_now;
  vrail_t s3_setpoint_now;
  vrail_t s4_setpoint_now;
  vrail_t s5_setpoint_now;

  // Operands of the partial products
  operand_t [RM_TERMS-1:0] coef_high;
  operand_t [RM_TERMS-1:0] coef_low;
  operand_t voltage_high;
  operand_t voltage_low;
  operand_t current_high;
  operand_t current_low;
  operand_t load_high;
  operand_t load_low;
  operand_t setpoint;
  operand_t setpoint_delta;

  logic [STATES-1:0][PARTS-1:0][PART_W-1:0] s2_part_sum;
  logic [STATES-1:0][PARTS-1:0][PART_W-1:0] s2_part_carry;
  sum_t [STATES-1:0] s3_sum;
  sum_t [STATES-1:0] s3_carry;
  logic [STATES-1:0][LOW_W-RM_COEF_FRAC-1:0] s4_low;
  logic [STATES-1:0] s4_low_carry;
  logic [STATES-1:0][HIGH_W-1:0] s4_sum_high;
  logic [STATES-1:0][HIGH_W-1:0] s4_carry_high;
  quotient_t [STATES-1:0] s5_quotient;

  // Split each signed operand into a signed upper and an unsigned lower half
  for (genvar term = 0; term < RM_TERMS; term++) begin : g_term
    assign coef_high[term] = operand_t'($signed(in_coef[term][RM_COEF_W-1:HALF_W]));
    assign coef_low[term]  = operand_t'(in_coef[term][HALF_W-1:0]);
  end

  assign voltage_high = operand_t'($signed(in_voltage[RM_STATE_W-1:HALF_W]));
  assign voltage_low = operand_t'(in_voltage[HALF_W-1:0]);
  assign current_high = operand_t'($signed(in_current[RM_STATE_W-1:HALF_W]));
  assign current_low = operand_t'(in_current[HALF_W-1:0]);
  assign load_high = operand_t'(in_load[RAIL_CURRENT_W-1:HALF_W]);
  assign load_low = operand_t'(in_load[HALF_W-1:0]);
  assign setpoint = operand_t'(in_setpoint);
  assign setpoint_delta = operand_t'(in_setpoint_delta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s2_valid <= in_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_rail <= in_rail;
    s3_rail <= s2_rail;
    s4_rail <= s3_rail;
    s5_rail <= s4_rail;
    s2_enable <= in_enable;
    s3_enable <= s2_enable;
    s4_enable <= s3_enable;
    s5_enable <= s4_enable;
    s2_setpoint_now <= in_setpoint_now;
    s3_setpoint_now <= s2_setpoint_now;
    s4_setpoint_now <= s3_setpoint_now;
    s5_setpoint_now <= s4_setpoint_now;
  end

  for (genvar state = 0; state < STATES; state++) begin : g_state
    localparam int unsigned FIRST = (state == STATE_V) ? int'(RM_A11) : int'(RM_A21);
    localparam int unsigned SECOND = (state == STATE_V) ? int'(RM_A12) : int'(RM_A22);
    localparam int unsigned LOAD = int'(RM_B1) + state;
    localparam int unsigned SET = int'(RM_C1) + state;
    localparam int unsigned SLOPE = int'(RM_D1) + state;

    operand_t [PARTS-1:0] part_left;
    operand_t [PARTS-1:0] part_right;
    logic [PARTS-1:0][PART_W-1:0] product_sum;
    logic [PARTS-1:0][PART_W-1:0] product_carry;
    logic [ROWS-1:0][SUM_W-1:0] rows;
    logic [SUM_W-1:0] tree_sum;
    logic [SUM_W-1:0] tree_carry;
    logic low_carry;
    logic [HIGH_W-1:0] high_sum;

    // The bits below the floor only feed the carry, and the sum cannot carry
    // out of bit 64
    // verilator lint_off UNUSEDSIGNAL
    logic [LOW_W-1:0] low_sum;
    logic high_carry;
    // verilator lint_on UNUSEDSIGNAL

    // Stage 1: partial products, at most 18 x 18 each
    assign part_left[0]   = coef_high[FIRST];
    assign part_right[0]  = voltage_high;
    assign part_left[1]   = coef_high[FIRST];
    assign part_right[1]  = voltage_low;
    assign part_left[2]   = coef_low[FIRST];
    assign part_right[2]  = voltage_high;
    assign part_left[3]   = coef_low[FIRST];
    assign part_right[3]  = voltage_low;
    assign part_left[4]   = coef_high[SECOND];
    assign part_right[4]  = current_high;
    assign part_left[5]   = coef_high[SECOND];
    assign part_right[5]  = current_low;
    assign part_left[6]   = coef_low[SECOND];
    assign part_right[6]  = current_high;
    assign part_left[7]   = coef_low[SECOND];
    assign part_right[7]  = current_low;
    assign part_left[8]   = coef_high[LOAD];
    assign part_right[8]  = load_high;
    assign part_left[9]   = coef_high[LOAD];
    assign part_right[9]  = load_low;
    assign part_left[10]  = coef_low[LOAD];
    assign part_right[10] = load_high;
    assign part_left[11]  = coef_low[LOAD];
    assign part_right[11] = load_low;
    assign part_left[12]  = coef_high[SET];
    assign part_right[12] = setpoint;
    assign part_left[13]  = coef_low[SET];
    assign part_right[13] = setpoint;
    assign part_left[14]  = coef_high[SLOPE];
    assign part_right[14] = setpoint_delta;
    assign part_left[15]  = coef_low[SLOPE];
    assign part_right[15] = setpoint_delta;

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      msk_rail_multiply #(
          .WIDTH(MUL_W)
      ) u_multiply (
          .left (part_left[part]),
          .right(part_right[part]),
          .sum  (product_sum[part]),
          .carry(product_carry[part])
      );
    end

    always_ff @(posedge clk) begin
      s2_part_sum[state]   <= product_sum;
      s2_part_carry[state] <= product_carry;
    end

    // Stage 2: reduce the placed product rows and their offset to two rows
    for (genvar part = 0; part < PARTS; part++) begin : g_row
      assign rows[2*part]   = SUM_W'(s2_part_sum[state][part]) << PART_SHIFT[part];
      assign rows[2*part+1] = SUM_W'(s2_part_carry[state][part]) << PART_SHIFT[part];
    end

    assign rows[ROWS-1] = PRODUCT_OFFSET;

    msk_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(SUM_W)
    ) u_tree (
        .rows (rows),
        .sum  (tree_sum),
        .carry(tree_carry)
    );

    always_ff @(posedge clk) begin
      s3_sum[state]   <= tree_sum;
      s3_carry[state] <= tree_carry;
    end

    // Stage 3: low half of the final add
    msk_rail_add #(
        .WIDTH(LOW_W)
    ) u_low (
        .left(s3_sum[state][LOW_W-1:0]),
        .right(s3_carry[state][LOW_W-1:0]),
        .carry_in(1'b0),
        .sum(low_sum),
        .carry_out(low_carry)
    );

    always_ff @(posedge clk) begin
      s4_low[state] <= low_sum[LOW_W-1:RM_COEF_FRAC];
      s4_low_carry[state] <= low_carry;
      s4_sum_high[state] <= s3_sum[state][SUM_W-1:LOW_W];
      s4_carry_high[state] <= s3_carry[state][SUM_W-1:LOW_W];
    end

    // Stage 4: high half, which leaves the sum floored by 2^20
    // Its segments are shorter than the adder's own, because a 16-bit ripple
    // and two selects left only some 40 ps at the slow corner.
    msk_rail_add #(
        .WIDTH(HIGH_W),
        .SEGMENT_W(HIGH_SEGMENT_W)
    ) u_high (
        .left(s4_sum_high[state]),
        .right(s4_carry_high[state]),
        .carry_in(s4_low_carry[state]),
        .sum(high_sum),
        .carry_out(high_carry)
    );

    always_ff @(posedge clk) begin
      s5_quotient[state] <= {high_sum, s4_low[state]};
    end
  end

  // Stage 5: saturate, or follow the set point while disabled
  assign out_valid = s5_valid;
  assign out_rail = s5_rail;
  assign out_setpoint_now = s5_setpoint_now;

  always_comb begin
    if (s5_enable) begin
      out_voltage = saturate(s5_quotient[STATE_V]);
      out_current = saturate(s5_quotient[STATE_I]);
      out_overflow = !fits(s5_quotient[STATE_V][QUOTIENT_W-1:RM_STATE_W-1]) ||
          !fits(s5_quotient[STATE_I][QUOTIENT_W-1:RM_STATE_W-1]);
    end else begin
      out_voltage  = state_t'({s5_setpoint_now, {RM_VGUARD{1'b0}}});
      out_current  = '0;
      out_overflow = 1'b0;
    end
  end

endmodule
