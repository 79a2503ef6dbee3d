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

  typedef logic [SUM_W-1:0] sum_t;

  rail_current_t tokens_q;
  rail_current_t refill_only;
  rail_current_t rate_capped;
  rail_current_t [NUM_GROUPS-1:0] after_charge;
  rail_current_t tokens_next;

  sum_t wide_tokens;
  sum_t wide_rate;
  sum_t wide_size_inv;
  rail_current_t refill_sum;
  sum_t refill_excess;
  sum_t rate_excess;
  logic refill_over;
  logic rate_over;

  // Three or four rows to two by full adders, then one carry-propagate add
  function automatic sum_t add3(sum_t first, sum_t second, sum_t third, logic carry_in);
    sum_t row_sum;
    sum_t row_carry;
    row_sum   = first ^ second ^ third;
    row_carry = ((first & second) | (first & third) | (second & third)) << 1;
    return row_sum + row_carry + SUM_W'(carry_in);
  endfunction

  function automatic sum_t add4(sum_t first, sum_t second, sum_t third, sum_t fourth,
                                logic carry_in);
    sum_t row_sum;
    sum_t row_carry;
    row_sum   = first ^ second ^ third;
    row_carry = ((first & second) | (first & third) | (second & third)) << 1;
    return add3(row_sum, row_carry, fourth, carry_in);
  endfunction

  assign wide_tokens = SUM_W'(tokens_q);
  assign wide_rate = SUM_W'(rate);
  assign wide_size_inv = ~SUM_W'(size);

  // Refill alone, sum and saturation compare side by side
  assign refill_sum = RAIL_CURRENT_W'(wide_tokens + wide_rate);
  assign refill_excess = add3(wide_tokens, wide_rate, wide_size_inv, 1'b0);
  assign refill_over = !refill_excess[SUM_W-1];
  assign refill_only = refill_over ? size : refill_sum;

  // An overdrawn bucket keeps only this cycle's refill
  assign rate_excess = wide_rate + wide_size_inv;
  assign rate_over = !rate_excess[SUM_W-1];
  assign rate_capped = rate_over ? size : RAIL_CURRENT_W'(rate);

  // Charge and refill for each group's candidate
  // The clamp at zero and the saturation are decided from their own sums, side
  // by side with the charged sum, so that the stage holds one carry-propagate
  // add before the selects.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    sum_t wide_step_inv;
    sum_t remainder;
    rail_current_t charged_sum;
    sum_t charged_excess;
    logic short_of_step;
    logic charged_over;

    assign wide_step_inv = ~SUM_W'(group_step[g]);
    assign remainder = wide_tokens + wide_step_inv + SUM_W'(1);
    assign short_of_step = remainder[SUM_W-1];
    assign charged_sum = RAIL_CURRENT_W'(add3(wide_tokens, wide_rate, wide_step_inv, 1'b1));
    assign charged_excess = add4(wide_tokens, wide_rate, wide_step_inv, wide_size_inv, 1'b1);
    assign charged_over = !charged_excess[SUM_W-1];

    always_comb begin
      if (short_of_step) begin
        after_charge[g] = rate_capped;
      end else if (charged_over) begin
        after_charge[g] = size;
      end else begin
        after_charge[g] = charged_sum;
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
