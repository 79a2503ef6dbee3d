// Demand total reciprocal

module msk_alloc_newton
  import msk_pkg::*;
(
    input logic clk,
    input key_t total,
    output logic [DEMAND_RECIP_W-1:0] recip,
    output logic [DEMAND_SHIFT_W-1:0] shift
);

  localparam int unsigned RESULT_W = DEMAND_RECIP_W;
  localparam int unsigned SHIFT_W = DEMAND_SHIFT_W;
  localparam int unsigned PRODUCT_W = 2 * RESULT_W;
  localparam int unsigned TOP_BIT = KEY_W - 1;
  localparam int unsigned X_LSB = KEY_W - RESULT_W + 1;
  localparam int unsigned HIGH_W = KEY_W - X_LSB;
  localparam int unsigned SEED_BITS = 5;
  localparam int unsigned SEED_ENTRIES = 1 << SEED_BITS;
  localparam int unsigned SEED_BASE = SEED_ENTRIES + 1;
  localparam int unsigned SEED_DIVIDEND = 1 << 22;
  localparam int unsigned STEP_SHIFT = 16;

  typedef logic [RESULT_W-1:0] result_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Build the seed table, floor(2^22 / (33 + index))
  result_t seed_table[SEED_ENTRIES];

  for (genvar i = 0; i < SEED_ENTRIES; i++) begin : g_seed
    localparam result_t SEED = RESULT_W'(SEED_DIVIDEND / (SEED_BASE + i));
    assign seed_table[i] = SEED;
  end

  // Find the leading one
  key_t   s1_total;
  shift_t s1_lead;
  shift_t s1_gap;
  logic   s1_nonzero;

  always_ff @(posedge clk) begin
    s1_total <= total;
    s1_nonzero <= |total;
    s1_lead <= '0;
    s1_gap <= SHIFT_W'(TOP_BIT);
    for (int i = 0; i < KEY_W; i++) begin
      if (total[i]) begin
        s1_lead <= SHIFT_W'(i);
        s1_gap  <= SHIFT_W'(TOP_BIT - i);
      end
    end
  end

  // Normalize to bit 29 and keep m >> 14
  logic [HIGH_W-1:0] s2_high;
  shift_t s2_lead;
  logic s2_nonzero;

  always_ff @(posedge clk) begin
    s2_high <= HIGH_W'((s1_total << s1_gap) >> X_LSB);
    s2_lead <= s1_lead;
    s2_nonzero <= s1_nonzero;
  end

  // Form x and look up the seed
  result_t s3_x;
  result_t s3_seed;
  shift_t  s3_lead;

  always_ff @(posedge clk) begin
    s3_x <= RESULT_W'(s2_high) + RESULT_W'(1);
    s3_seed <= s2_nonzero ? seed_table[s2_high[HIGH_W-2-:SEED_BITS]] : '0;
    s3_lead <= s2_lead;
  end

  // Newton steps, each multiply split over two stages: the product in
  // carry-save form, then the sum of its two rows. The error term
  // 2^17 - (((x * y) >> 16) + 1) equals the inverted 17 bits of
  // (x * y) >> 16, because that quotient stays below 2^17 for every operand
  // (at most 65536), so no adder is needed between the products.
  typedef struct packed {
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
  } parts_t;

  localparam int unsigned STEPS = 4;
  localparam int unsigned ADD_SEGMENTS = 3;

  result_t multiply_left[STEPS];
  result_t multiply_right[STEPS];
  parts_t  multiply_parts[STEPS];
  parts_t  add_parts[STEPS];
  result_t add_high[STEPS];

  for (genvar k = 0; k < STEPS; k++) begin : g_step
    // The bits below the quotient and the carry out are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [PRODUCT_W-1:0] product;
    logic carry_out;
    // verilator lint_on UNUSEDSIGNAL

    msk_csa_multiply #(
        .LEFT_W(RESULT_W),
        .RIGHT_W(RESULT_W),
        .PRODUCT_W(PRODUCT_W)
    ) u_multiply (
        .left(multiply_left[k]),
        .right(multiply_right[k]),
        .sum(multiply_parts[k].sum),
        .carry(multiply_parts[k].carry)
    );

    msk_select_add #(
        .WIDTH(PRODUCT_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_add (
        .left(add_parts[k].sum),
        .right(add_parts[k].carry),
        .carry_in(1'b0),
        .sum(product),
        .carry_out(carry_out)
    );

    assign add_high[k] = RESULT_W'(product >> STEP_SHIFT);
  end

  // Multiply x by the seed
  result_t s4_x;
  result_t s4_y;
  parts_t  s4_parts;
  shift_t  s4_lead;

  assign multiply_left[0]  = s3_x;
  assign multiply_right[0] = s3_seed;

  always_ff @(posedge clk) begin
    s4_x <= s3_x;
    s4_y <= s3_seed;
    s4_parts <= multiply_parts[0];
    s4_lead <= s3_lead;
  end

  result_t s5_x;
  result_t s5_y;
  result_t s5_q;
  shift_t  s5_lead;

  assign add_parts[0] = s4_parts;

  always_ff @(posedge clk) begin
    s5_x <= s4_x;
    s5_y <= s4_y;
    s5_q <= add_high[0];
    s5_lead <= s4_lead;
  end

  // Refine the seed
  result_t s6_x;
  parts_t  s6_parts;
  shift_t  s6_lead;

  assign multiply_left[1]  = s5_y;
  assign multiply_right[1] = ~s5_q;

  always_ff @(posedge clk) begin
    s6_x <= s5_x;
    s6_parts <= multiply_parts[1];
    s6_lead <= s5_lead;
  end

  result_t s7_x;
  result_t s7_y;
  shift_t  s7_lead;

  assign add_parts[1] = s6_parts;

  always_ff @(posedge clk) begin
    s7_x <= s6_x;
    s7_y <= add_high[1];
    s7_lead <= s6_lead;
  end

  // Multiply x by the first estimate
  result_t s8_y;
  parts_t  s8_parts;
  shift_t  s8_lead;

  assign multiply_left[2]  = s7_y;
  assign multiply_right[2] = s7_x;

  always_ff @(posedge clk) begin
    s8_y <= s7_y;
    s8_parts <= multiply_parts[2];
    s8_lead <= s7_lead;
  end

  result_t s9_y;
  result_t s9_q;
  shift_t  s9_lead;

  assign add_parts[2] = s8_parts;

  always_ff @(posedge clk) begin
    s9_y <= s8_y;
    s9_q <= add_high[2];
    s9_lead <= s8_lead;
  end

  // Refine the first estimate
  parts_t s10_parts;
  shift_t s10_lead;

  assign multiply_left[3]  = s9_y;
  assign multiply_right[3] = ~s9_q;

  always_ff @(posedge clk) begin
    s10_parts <= multiply_parts[3];
    s10_lead  <= s9_lead;
  end

  assign add_parts[3] = s10_parts;

  always_ff @(posedge clk) begin
    recip <= add_high[3];
    shift <= s10_lead;
  end

endmodule
