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

  // Newton steps, each multiply in its own stage. The error term
  // 2^17 - (((x * y) >> 16) + 1) equals the inverted 17 bits of
  // (x * y) >> 16, because that quotient stays below 2^17 for every
  // operand (at most 65536), so no adder is needed between the products.
  function automatic result_t product_high(result_t left, result_t right);
    return RESULT_W'((PRODUCT_W'(left) * PRODUCT_W'(right)) >> STEP_SHIFT);
  endfunction

  // Multiply x by the seed
  result_t s4_x;
  result_t s4_y;
  result_t s4_q;
  shift_t  s4_lead;

  always_ff @(posedge clk) begin
    s4_x <= s3_x;
    s4_y <= s3_seed;
    s4_q <= product_high(s3_x, s3_seed);
    s4_lead <= s3_lead;
  end

  // Refine the seed
  result_t s5_x;
  result_t s5_y;
  shift_t  s5_lead;

  always_ff @(posedge clk) begin
    s5_x <= s4_x;
    s5_y <= product_high(s4_y, ~s4_q);
    s5_lead <= s4_lead;
  end

  // Multiply x by the first estimate
  result_t s6_y;
  result_t s6_q;
  shift_t  s6_lead;

  always_ff @(posedge clk) begin
    s6_y <= s5_y;
    s6_q <= product_high(s5_x, s5_y);
    s6_lead <= s5_lead;
  end

  // Refine the first estimate
  always_ff @(posedge clk) begin
    recip <= product_high(s6_y, ~s6_q);
    shift <= s6_lead;
  end

endmodule
