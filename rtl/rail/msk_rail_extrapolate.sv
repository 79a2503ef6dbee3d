// Rail voltage, droop and margin

module msk_rail_extrapolate
  import msk_pkg::*;
#(
    parameter int unsigned RAIL_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [RAIL_W-1:0] in_rail,
    input logic signed [RM_STATE_W-1:0] in_voltage,
    input logic signed [RM_STATE_W-1:0] in_previous,
    input vrail_t in_setpoint_now,
    input logic [RM_HORIZON_W-1:0] in_horizon,
    input vcode_t in_vmin,
    input logic in_overflow,

    output logic out_valid,
    output logic [RAIL_W-1:0] out_rail,
    output vrail_t out_voltage,
    output vdiff_t out_droop,
    output vdiff_t out_margin,
    output logic out_overflow
);

  localparam int unsigned SLOPE_W = RM_STATE_W + 1;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned MUL_W = 18;
  localparam int unsigned PART_W = 2 * MUL_W;
  localparam int unsigned EXT_W = 42;
  localparam int unsigned DROOP_ROWS = 7;
  localparam int unsigned MARGIN_ROWS = 9;
  localparam int unsigned CODE_SHIFT = RM_VGUARD;
  localparam int unsigned FINAL_SEGMENT_W = 11;

  // 200 rail codes per regulator code, as three shifted copies
  localparam int unsigned VMIN_SHIFT_0 = CODE_SHIFT + 7;
  localparam int unsigned VMIN_SHIFT_1 = CODE_SHIFT + 6;
  localparam int unsigned VMIN_SHIFT_2 = CODE_SHIFT + 3;

  typedef logic signed [MUL_W-1:0] operand_t;
  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;

  // Constants left out of the two carry-save products of H s
  localparam ext_t PRODUCT_OFFSET = ((EXT_W'(1) << MUL_W) - (EXT_W'(1) << (PART_W - 1))) *
      ((EXT_W'(1) << HALF_W) + EXT_W'(1));

  // The negations of the droop rows add 1 each, the margin's three table rows
  // add 1 each
  localparam ext_t DROOP_CONSTANT = EXT_W'(5) - PRODUCT_OFFSET;
  localparam ext_t MARGIN_CONSTANT = EXT_W'(3) + PRODUCT_OFFSET;

  // Floor to rail codes and clamp to the signed 17-bit range
  function automatic vdiff_t clamp_code(logic [EXT_W-CODE_SHIFT-1:0] value);
    if (value[EXT_W-CODE_SHIFT-1:VDIFF_W-1] == '0 || value[EXT_W-CODE_SHIFT-1:VDIFF_W-1] == '1) begin
      return value[VDIFF_W-1:0];
    end
    return value[EXT_W-CODE_SHIFT-1] ? {1'b1, {(VDIFF_W - 1) {1'b0}}} : {1'b0, {(VDIFF_W - 1) {1'b1}}};
  endfunction

  logic s6_valid;
  logic s7_valid;
  logic s8_valid;
  logic s9_valid;
  logic s10_valid;

  logic [RAIL_W-1:0] s6_rail;
  logic [RAIL_W-1:0] s7_rail;
  logic [RAIL_W-1:0] s8_rail;
  logic [RAIL_W-1:0] s9_rail;
  logic [RAIL_W-1:0] s10_rail;
  logic s6_overflow;
  logic s7_overflow;
  logic s8_overflow;
  logic s9_overflow;
  logic s10_overflow;

  logic signed [RM_STATE_W-1:0] s6_voltage;
  logic signed [RM_STATE_W-1:0] s7_voltage;
  logic signed [RM_STATE_W-1:0] s8_voltage;
  logic signed [RM_STATE_W-1:0] s6_previous;
  vrail_t s6_setpoint_now;
  vrail_t s7_setpoint_now;
  vrail_t s8_setpoint_now;
  logic [RM_HORIZON_W-1:0] s6_horizon;
  logic [RM_HORIZON_W-1:0] s7_horizon;
  vcode_t s6_vmin;
  vcode_t s7_vmin;
  vcode_t s8_vmin;
  vrail_t s7_code;
  vrail_t s8_code;
  vrail_t s9_code;
  vrail_t s10_code;

  slope_t slope;
  slope_t s7_slope;
  operand_t horizon;
  logic [PART_W-1:0] part_low_sum;
  logic [PART_W-1:0] part_low_carry;
  logic [PART_W-1:0] part_high_sum;
  logic [PART_W-1:0] part_high_carry;
  logic [PART_W-1:0] s8_part_low_sum;
  logic [PART_W-1:0] s8_part_low_carry;
  logic [PART_W-1:0] s8_part_high_sum;
  logic [PART_W-1:0] s8_part_high_carry;

  logic [DROOP_ROWS-1:0][EXT_W-1:0] droop_rows;
  logic [MARGIN_ROWS-1:0][EXT_W-1:0] margin_rows;
  logic [EXT_W-1:0] droop_sum;
  logic [EXT_W-1:0] droop_carry;
  logic [EXT_W-1:0] margin_sum;
  logic [EXT_W-1:0] margin_carry;
  logic [EXT_W-1:0] s9_droop_sum;
  logic [EXT_W-1:0] s9_droop_carry;
  logic [EXT_W-1:0] s9_margin_sum;
  logic [EXT_W-1:0] s9_margin_carry;
  logic [EXT_W-CODE_SHIFT-1:0] s10_droop;
  logic [EXT_W-CODE_SHIFT-1:0] s10_margin;

  // The fraction bits below a rail code and the carries out of exact sums
  // are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic slope_carry;
  logic [EXT_W-1:0] droop_full;
  logic droop_full_carry;
  logic [EXT_W-1:0] margin_full;
  logic margin_full_carry;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      s8_valid  <= 1'b0;
      s9_valid  <= 1'b0;
      s10_valid <= 1'b0;
    end else begin
      s6_valid  <= in_valid;
      s7_valid  <= s6_valid;
      s8_valid  <= s7_valid;
      s9_valid  <= s8_valid;
      s10_valid <= s9_valid;
    end
  end

  always_ff @(posedge clk) begin
    s6_rail <= in_rail;
    s7_rail <= s6_rail;
    s8_rail <= s7_rail;
    s9_rail <= s8_rail;
    s10_rail <= s9_rail;
    s6_overflow <= in_overflow;
    s7_overflow <= s6_overflow;
    s8_overflow <= s7_overflow;
    s9_overflow <= s8_overflow;
    s10_overflow <= s9_overflow;
  end

  always_ff @(posedge clk) begin
    s6_voltage <= in_voltage;
    s6_previous <= in_previous;
    s6_setpoint_now <= in_setpoint_now;
    s6_horizon <= in_horizon;
    s6_vmin <= in_vmin;
  end

  // Stage 6: slope over the step and the clamped voltage code
  msk_rail_add #(
      .WIDTH(SLOPE_W)
  ) u_slope (
      .left(SLOPE_W'(s6_voltage)),
      .right(~SLOPE_W'(s6_previous)),
      .carry_in(1'b1),
      .sum(slope),
      .carry_out(slope_carry)
  );

  always_ff @(posedge clk) begin
    s7_slope <= slope;
    s7_voltage <= s6_voltage;
    s7_setpoint_now <= s6_setpoint_now;
    s7_horizon <= s6_horizon;
    s7_vmin <= s6_vmin;
    if (s6_voltage[RM_STATE_W-1]) begin
      s7_code <= '0;
    end else if (s6_voltage[RM_STATE_W-2:VRAIL_W+CODE_SHIFT] != '0) begin
      s7_code <= '1;
    end else begin
      s7_code <= s6_voltage[VRAIL_W+CODE_SHIFT-1:CODE_SHIFT];
    end
  end

  // Stage 7: horizon times slope in two partial products
  assign horizon = operand_t'(s7_horizon);

  msk_rail_multiply #(
      .WIDTH(MUL_W)
  ) u_multiply_low (
      .left (operand_t'(s7_slope[HALF_W-1:0])),
      .right(horizon),
      .sum  (part_low_sum),
      .carry(part_low_carry)
  );

  msk_rail_multiply #(
      .WIDTH(MUL_W)
  ) u_multiply_high (
      .left (operand_t'($signed(s7_slope[SLOPE_W-1:HALF_W]))),
      .right(horizon),
      .sum  (part_high_sum),
      .carry(part_high_carry)
  );

  always_ff @(posedge clk) begin
    s8_part_low_sum <= part_low_sum;
    s8_part_low_carry <= part_low_carry;
    s8_part_high_sum <= part_high_sum;
    s8_part_high_carry <= part_high_carry;
    s8_voltage <= s7_voltage;
    s8_setpoint_now <= s7_setpoint_now;
    s8_vmin <= s7_vmin;
    s8_code <= s7_code;
  end

  // Stage 8: set point minus extrapolated voltage, and extrapolated voltage
  // minus table voltage, each as two rows
  always_comb begin
    ext_t voltage;
    ext_t vmin;
    voltage = EXT_W'(s8_voltage);
    vmin = EXT_W'(s8_vmin);

    droop_rows[0] = EXT_W'(s8_setpoint_now) << CODE_SHIFT;
    droop_rows[1] = ~voltage;
    droop_rows[2] = ~EXT_W'(s8_part_low_sum);
    droop_rows[3] = ~EXT_W'(s8_part_low_carry);
    droop_rows[4] = ~(EXT_W'(s8_part_high_sum) << HALF_W);
    droop_rows[5] = ~(EXT_W'(s8_part_high_carry) << HALF_W);
    droop_rows[6] = DROOP_CONSTANT;

    margin_rows[0] = voltage;
    margin_rows[1] = EXT_W'(s8_part_low_sum);
    margin_rows[2] = EXT_W'(s8_part_low_carry);
    margin_rows[3] = EXT_W'(s8_part_high_sum) << HALF_W;
    margin_rows[4] = EXT_W'(s8_part_high_carry) << HALF_W;
    margin_rows[5] = ~(vmin << VMIN_SHIFT_0);
    margin_rows[6] = ~(vmin << VMIN_SHIFT_1);
    margin_rows[7] = ~(vmin << VMIN_SHIFT_2);
    margin_rows[8] = MARGIN_CONSTANT;
  end

  msk_csa_tree #(
      .ROWS (DROOP_ROWS),
      .WIDTH(EXT_W)
  ) u_droop_tree (
      .rows (droop_rows),
      .sum  (droop_sum),
      .carry(droop_carry)
  );

  msk_csa_tree #(
      .ROWS (MARGIN_ROWS),
      .WIDTH(EXT_W)
  ) u_margin_tree (
      .rows (margin_rows),
      .sum  (margin_sum),
      .carry(margin_carry)
  );

  always_ff @(posedge clk) begin
    s9_droop_sum <= droop_sum;
    s9_droop_carry <= droop_carry;
    s9_margin_sum <= margin_sum;
    s9_margin_carry <= margin_carry;
    s9_code <= s8_code;
  end

  // Stage 9: final adds
  msk_rail_add #(
      .WIDTH(EXT_W),
      .SEGMENT_W(FINAL_SEGMENT_W)
  ) u_droop_add (
      .left(s9_droop_sum),
      .right(s9_droop_carry),
      .carry_in(1'b0),
      .sum(droop_full),
      .carry_out(droop_full_carry)
  );

  msk_rail_add #(
      .WIDTH(EXT_W),
      .SEGMENT_W(FINAL_SEGMENT_W)
  ) u_margin_add (
      .left(s9_margin_sum),
      .right(s9_margin_carry),
      .carry_in(1'b0),
      .sum(margin_full),
      .carry_out(margin_full_carry)
  );

  always_ff @(posedge clk) begin
    s10_droop  <= droop_full[EXT_W-1:CODE_SHIFT];
    s10_margin <= margin_full[EXT_W-1:CODE_SHIFT];
    s10_code   <= s9_code;
  end

  // Stage 10: clamp to rail codes
  assign out_valid = s10_valid;
  assign out_rail = s10_rail;
  assign out_voltage = s10_code;
  assign out_droop = clamp_code(s10_droop);
  assign out_margin = clamp_code(s10_margin);
  assign out_overflow = s10_overflow;

endmodule
