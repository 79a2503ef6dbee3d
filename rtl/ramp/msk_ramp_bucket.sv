// Token bucket of one rail

module msk_ramp_bucket
  import msk_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 3
) (
    input logic clk,
    input logic rst_n,
    input rail_current_t size,
    input current_t rate,
    input logic [NUM_GROUPS-1:0] charge_group,
    input current_t [NUM_GROUPS-1:0] group_step,
    output rail_current_t tokens
);

  localparam int unsigned SUM_W = RAIL_CURRENT_W + 2;
  localparam int unsigned ADD_SEGMENTS = 3;

  typedef logic [SUM_W-1:0] sum_t;

  rail_current_t tokens_q;
  rail_current_t refill_only;
  rail_current_t rate_capped;
  rail_current_t [NUM_GROUPS-1:0] after_charge;
  rail_current_t tokens_next;

  sum_t wide_tokens;
  sum_t wide_rate;
  sum_t wide_size_inv;
  sum_t refill_excess_sum;
  sum_t refill_excess_carry;
  logic refill_over;
  logic rate_over;

  // Only the sign bits of the compare sums are read, and every carry out of
  // the top bit is dropped, because the sums are modulo 2^SUM_W
  // verilator lint_off UNUSEDSIGNAL
  sum_t refill_sum;
  sum_t refill_excess;
  sum_t rate_excess;
  logic [2:0] refill_carry_out;
  // verilator lint_on UNUSEDSIGNAL

  // Three rows to two by full adders
  function automatic sum_t row_sum(sum_t first, sum_t second, sum_t third);
    return first ^ second ^ third;
  endfunction

  function automatic sum_t row_carry(sum_t first, sum_t second, sum_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  assign wide_tokens = SUM_W'(tokens_q);
  assign wide_rate = SUM_W'(rate);
  assign wide_size_inv = ~SUM_W'(size);

  // Refill alone, sum and saturation compare side by side
  // Every carry-propagate add below is split into segments with a carry
  // select, because the bucket updates every cycle and a ripple over all bits
  // misses the cycle at the slow corner.
  msk_select_add #(
      .WIDTH(SUM_W),
      .SEGMENTS(ADD_SEGMENTS)
  ) u_refill_add (
      .left(wide_tokens),
      .right(wide_rate),
      .carry_in(1'b0),
      .sum(refill_sum),
      .carry_out(refill_carry_out[0])
  );

  assign refill_excess_sum = row_sum(wide_tokens, wide_rate, wide_size_inv);
  assign refill_excess_carry = row_carry(wide_tokens, wide_rate, wide_size_inv);

  msk_select_add #(
      .WIDTH(SUM_W),
      .SEGMENTS(ADD_SEGMENTS)
  ) u_refill_excess_add (
      .left(refill_excess_sum),
      .right(refill_excess_carry),
      .carry_in(1'b0),
      .sum(refill_excess),
      .carry_out(refill_carry_out[1])
  );

  assign refill_over = !refill_excess[SUM_W-1];
  assign refill_only = refill_over ? size : RAIL_CURRENT_W'(refill_sum);

  // An overdrawn bucket keeps only this cycle's refill
  msk_select_add #(
      .WIDTH(SUM_W),
      .SEGMENTS(ADD_SEGMENTS)
  ) u_rate_excess_add (
      .left(wide_rate),
      .right(wide_size_inv),
      .carry_in(1'b0),
      .sum(rate_excess),
      .carry_out(refill_carry_out[2])
  );

  assign rate_over = !rate_excess[SUM_W-1];
  assign rate_capped = rate_over ? size : RAIL_CURRENT_W'(rate);

  // Charge and refill for each group's candidate
  // The clamp at zero and the saturation are decided from their own sums, side
  // by side with the charged sum, so that the stage holds one carry-propagate
  // add before the selects.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    sum_t wide_step_inv;
    sum_t charged_row_sum;
    sum_t charged_row_carry;
    sum_t excess_row_sum;
    sum_t excess_row_carry;
    logic short_of_step;
    logic charged_over;

    // verilator lint_off UNUSEDSIGNAL
    sum_t remainder;
    sum_t charged_sum;
    sum_t charged_excess;
    logic [2:0] carry_out;
    // verilator lint_on UNUSEDSIGNAL

    assign wide_step_inv = ~SUM_W'(group_step[g]);

    // Tokens less the step, for the clamp at zero
    msk_select_add #(
        .WIDTH(SUM_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_remainder_add (
        .left(wide_tokens),
        .right(wide_step_inv),
        .carry_in(1'b1),
        .sum(remainder),
        .carry_out(carry_out[0])
    );

    assign short_of_step = remainder[SUM_W-1];

    // Tokens less the step plus the refill
    assign charged_row_sum = row_sum(wide_tokens, wide_rate, wide_step_inv);
    assign charged_row_carry = row_carry(wide_tokens, wide_rate, wide_step_inv);

    msk_select_add #(
        .WIDTH(SUM_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_charged_add (
        .left(charged_row_sum),
        .right(charged_row_carry),
        .carry_in(1'b1),
        .sum(charged_sum),
        .carry_out(carry_out[1])
    );

    // The same against the size, for the saturation
    assign excess_row_sum = row_sum(charged_row_sum, charged_row_carry, wide_size_inv);
    assign excess_row_carry = row_carry(charged_row_sum, charged_row_carry, wide_size_inv);

    msk_select_add #(
        .WIDTH(SUM_W),
        .SEGMENTS(ADD_SEGMENTS)
    ) u_excess_add (
        .left(excess_row_sum),
        .right(excess_row_carry),
        .carry_in(1'b1),
        .sum(charged_excess),
        .carry_out(carry_out[2])
    );

    assign charged_over = !charged_excess[SUM_W-1];

    always_comb begin
      if (short_of_step) begin
        after_charge[g] = rate_capped;
      end else if (charged_over) begin
        after_charge[g] = size;
      end else begin
        after_charge[g] = RAIL_CURRENT_W'(charged_sum);
      end
    end
  end

  // Select by the granted group
  always_comb begin
    tokens_next = (|charge_group) ? '0 : refill_only;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      tokens_next = tokens_next | (after_charge[g] & {RAIL_CURRENT_W{charge_group[g]}});
    end
  end

  always_ff @(posedge clk) begin
    // Start empty, since the wakes granted before a reset are not known
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_next;
    end
  end

  assign tokens = tokens_q;

endmodule
