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
  rail_current_t refill_q;

  sum_t wide_tokens;
  sum_t wide_refill;
  sum_t wide_rate;
  sum_t wide_size_inv;

  // Refill alone
  logic refill_over;
  logic rate_over;
  rail_current_t refill_only;

  // Charge
  sum_t [NUM_GROUPS-1:0] remainder;
  sum_t [NUM_GROUPS-1:0] charged_sum;
  logic [NUM_GROUPS-1:0] short_of_step;
  logic [NUM_GROUPS-1:0] charged_over;

  // Selects of the next tokens
  logic charge_none;
  logic take_size;
  logic take_rate;
  logic take_refill;
  logic [NUM_GROUPS-1:0] take_charged;
  rail_current_t tokens_next;

  // Only the low bits of the sums and the sign bits of the compare sums are
  // read
  // verilator lint_off UNUSEDSIGNAL
  sum_t refill_sum;
  sum_t refill_excess;
  sum_t rate_excess;
  // verilator lint_on UNUSEDSIGNAL

  // Three rows to two by full adders
  function automatic sum_t row_sum(sum_t first, sum_t second, sum_t third);
    return first ^ second ^ third;
  endfunction

  function automatic sum_t row_carry(sum_t first, sum_t second, sum_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // Add two rows with a Kogge-Stone carry tree
  // Write the carries out as a prefix tree, because synthesis builds a plain
  // "+" as a ripple chain where it sees time to spare, and a compare behind a
  // ripple chain misses the cycle. Where only the sign bit is read, synthesis
  // keeps just its cone.
  function automatic sum_t prefix_add(sum_t left, sum_t right, logic carry_in);
    logic [SUM_W:0] generate_bit;
    logic [SUM_W:0] propagate_bit;
    generate_bit  = {left & right, carry_in};
    propagate_bit = {left ^ right, 1'b0};
    for (int span = 1; span <= SUM_W; span = span * 2) begin
      for (int i = SUM_W; i >= span; i--) begin
        generate_bit[i]  = generate_bit[i] | (propagate_bit[i] & generate_bit[i-span]);
        propagate_bit[i] = propagate_bit[i] & propagate_bit[i-span];
      end
    end
    return left ^ right ^ generate_bit[SUM_W-1:0];
  endfunction

  function automatic sum_t add_rows(sum_t first, sum_t second, sum_t third, logic carry_in);
    return prefix_add(row_sum(first, second, third), row_carry(first, second, third), carry_in);
  endfunction

  assign wide_tokens = SUM_W'(tokens_q);
  assign wide_refill = SUM_W'(refill_q);
  assign wide_rate = SUM_W'(rate);
  assign wide_size_inv = ~SUM_W'(size);

  // Refill alone and its saturation
  assign refill_sum = prefix_add(wide_tokens, wide_rate, 1'b0);
  assign refill_excess = add_rows(wide_tokens, wide_rate, wide_size_inv, 1'b0);
  assign refill_over = !refill_excess[SUM_W-1];
  assign refill_only = refill_over ? size : RAIL_CURRENT_W'(refill_sum);

  // Saturation of the refill alone, for an overdrawn bucket
  assign rate_excess = prefix_add(wide_rate, wide_size_inv, 1'b0);
  assign rate_over = !rate_excess[SUM_W-1];

  // Charge each group's step, then refill
  // The charge reads the tokens from refill_q, the refill of the cycle before,
  // not from tokens_q. A rail grants at most once in three cycles, so the
  // cycle before a charge never charges and the two registers agree. The
  // charge then starts from a register with few loads, away from the
  // decision's compares.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    // verilator lint_off UNUSEDSIGNAL
    sum_t charged_excess;
    // verilator lint_on UNUSEDSIGNAL

    assign remainder[g] = prefix_add(wide_refill, ~SUM_W'(group_step[g]), 1'b1);
    assign short_of_step[g] = remainder[g][SUM_W-1];
    assign charged_sum[g] = prefix_add(remainder[g], wide_rate, 1'b0);
    assign charged_excess = add_rows(remainder[g], wide_rate, wide_size_inv, 1'b0);
    assign charged_over[g] = !charged_excess[SUM_W-1];
  end

  // Decode the source of the next tokens
  always_comb begin
    charge_none = !(|charge_group);
    take_size   = 1'b0;
    take_rate   = 1'b0;
    take_refill = charge_none;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      take_size = take_size || (charge_group[g] && short_of_step[g] && rate_over);
      take_size = take_size || (charge_group[g] && !short_of_step[g] && charged_over[g]);
      take_rate = take_rate || (charge_group[g] && short_of_step[g] && !rate_over);
      take_charged[g] = charge_group[g] && !short_of_step[g] && !charged_over[g];
    end
  end

  always_comb begin
    tokens_next = refill_only & {RAIL_CURRENT_W{take_refill}};
    tokens_next = tokens_next | (size & {RAIL_CURRENT_W{take_size}});
    tokens_next = tokens_next | (RAIL_CURRENT_W'(rate) & {RAIL_CURRENT_W{take_rate}});
    for (int g = 0; g < NUM_GROUPS; g++) begin
      tokens_next = tokens_next |
          (RAIL_CURRENT_W'(charged_sum[g]) & {RAIL_CURRENT_W{take_charged[g]}});
    end
  end

  always_ff @(posedge clk) begin
    // Start empty, since the wakes granted before a reset are not known
    if (!rst_n) begin
      tokens_q <= '0;
      refill_q <= '0;
    end else begin
      tokens_q <= tokens_next;
      refill_q <= refill_only;
    end
  end

  assign tokens = tokens_q;

endmodule
