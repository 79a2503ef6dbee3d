// Capping PI pipeline

module msk_cap_pi
  import msk_pkg::*;
#(
    parameter int unsigned SCOPE_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input logic [SCOPE_W-1:0] in_scope,
    input logic in_thermal,
    input budget_t in_limit,
    input budget_t in_meas,
    input logic signed [PKG_POWER_W:0] in_delta,
    input gain_t in_kp,
    input gain_t in_ki,
    input budget_t in_max,
    input budget_t in_integ,
    input logic in_block_up,
    input logic in_block_down,
    input logic in_clamp,
    input budget_t in_priced,
    input logic in_moves,
    input logic in_package,

    output logic integ_valid,
    output logic [SCOPE_W-1:0] integ_scope,
    output budget_t integ_value,

    output logic out_valid,
    output logic [SCOPE_W-1:0] out_scope,
    output budget_t out_value,
    output logic out_high,
    output logic out_low
);

  localparam int unsigned ERR_W = BUDGET_W + 2;
  localparam int unsigned ERR_HALF_W = ERR_W / 2;
  localparam int unsigned GAIN_HALF_W = GAIN_W / 2;
  localparam int unsigned ERR_QUARTER_W = ERR_W / 4;
  localparam int unsigned PART_W = ERR_QUARTER_W + GAIN_HALF_W;
  localparam int unsigned PAIR_W = ERR_HALF_W + GAIN_W + 1;
  localparam int unsigned PAIR_LOW_W = PAIR_W / 2;
  localparam int unsigned PROD_W = ERR_W + GAIN_W;
  localparam int unsigned SCALED_W = PROD_W - GAIN_FRAC;
  localparam int unsigned TERM_W = BUDGET_W + 1;
  localparam int unsigned SUM_W = BUDGET_W + 2;
  localparam int unsigned HALF_W = SUM_W / 2;
  localparam int unsigned THERM_SHIFT = 6;
  localparam int unsigned DEPTH = 9;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Partial products of one gain, by error quarter and gain half
  typedef struct packed {
    logic [PART_W-1:0] e0_g0;
    logic [PART_W-1:0] e0_g1;
    logic [PART_W-1:0] e1_g0;
    logic [PART_W-1:0] e1_g1;
    logic [PART_W-1:0] e2_g0;
    logic [PART_W-1:0] e2_g1;
    logic signed [PART_W:0] e3_g0;
    logic signed [PART_W:0] e3_g1;
  } parts_t;

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][SCOPE_W-1:0] scope_q;

  // Operand registers
  logic s1_thermal;
  budget_t s1_limit;
  budget_t s1_meas;
  logic signed [PKG_POWER_W:0] s1_delta;
  gain_t s1_kp;
  gain_t s1_ki;
  budget_t s1_max;
  budget_t s1_integ;
  logic s1_block_up;
  logic s1_block_down;
  logic s1_clamp;
  budget_t s1_priced;
  logic s1_moves;
  logic s1_package;

  // Error registers
  err_t s2_err;
  logic s2_thermal;
  gain_t s2_kp;
  gain_t s2_ki;
  budget_t s2_max;
  budget_t s2_integ;
  budget_t s2_integ_max;
  budget_t s2_limit;
  logic s2_climb;
  logic s2_lead;
  logic [BUDGET_W:0] s2_lead_top;
  logic s2_block_up;
  logic s2_block_down;
  logic s2_clamp;

  // Partial product registers
  parts_t s3_prop;
  parts_t s3_step;
  logic s3_thermal;
  budget_t s3_max;
  budget_t s3_integ;
  budget_t s3_integ_max;
  logic s3_block_up;
  logic s3_block_down;
  logic s3_clamp;

  // Pair sum registers
  logic [PAIR_W-2:0] s4_prop_low;
  pair_t s4_prop_high;
  logic [PAIR_W-2:0] s4_step_low;
  pair_t s4_step_high;
  logic s4_thermal;
  budget_t s4_max;
  budget_t s4_integ;
  budget_t s4_integ_max;
  logic s4_block_up;
  logic s4_block_down;
  logic s4_clamp;

  // Scaled term registers
  scaled_t s5_prop;
  scaled_t s5_step;
  budget_t s5_max;
  budget_t s5_integ;
  budget_t s5_integ_max;
  logic s5_block_up;
  logic s5_block_down;
  logic s5_clamp;

  // Saturated term registers
  term_t s6_prop;
  term_t s6_step;
  budget_t s6_max;
  budget_t s6_integ;
  budget_t s6_integ_max;

  // Integrator sum registers
  sum_t s7_sum;
  term_t s7_prop;
  budget_t s7_max;
  budget_t s7_integ_max;

  // Clamped integrator registers
  budget_t s8_integ;
  term_t s8_prop;
  budget_t s8_max;

  // Output sum registers
  sum_t s9_sum;
  budget_t s9_max;

  prod_t prop_product;
  prod_t step_product;
  scaled_t prop_scaled;
  scaled_t step_scaled;
  term_t prop_term;
  term_t step_term;
  logic track_priced;

  // Multiply in quarters of the error, so that each product is short. The
  // top quarter carries the sign.
  function automatic parts_t multiply(err_t err, gain_t gain);
    parts_t parts;
    logic [ERR_QUARTER_W-1:0] err_0;
    logic [ERR_QUARTER_W-1:0] err_1;
    logic [ERR_QUARTER_W-1:0] err_2;
    logic signed [ERR_QUARTER_W-1:0] err_3;
    logic [GAIN_HALF_W-1:0] gain_low;
    logic [GAIN_HALF_W-1:0] gain_high;
    err_0 = err[ERR_QUARTER_W-1:0];
    err_1 = err[2*ERR_QUARTER_W-1:ERR_QUARTER_W];
    err_2 = err[3*ERR_QUARTER_W-1:2*ERR_QUARTER_W];
    err_3 = err[ERR_W-1:3*ERR_QUARTER_W];
    gain_low = gain[GAIN_HALF_W-1:0];
    gain_high = gain[GAIN_W-1:GAIN_HALF_W];
    parts.e0_g0 = err_0 * gain_low;
    parts.e0_g1 = err_0 * gain_high;
    parts.e1_g0 = err_1 * gain_low;
    parts.e1_g1 = err_1 * gain_high;
    parts.e2_g0 = err_2 * gain_low;
    parts.e2_g1 = err_2 * gain_high;
    parts.e3_g0 = err_3 * $signed({1'b0, gain_low});
    parts.e3_g1 = err_3 * $signed({1'b0, gain_high});
    return parts;
  endfunction

  // Add four rows of one error half by two levels of full adders and a split
  // add, the upper half picked by the lower carry
  function automatic pair_t pair_sum(pair_t first, pair_t second, pair_t third, pair_t fourth);
    pair_t sum_1;
    pair_t carry_1;
    pair_t sum_2;
    pair_t carry_2;
    logic [PAIR_LOW_W:0] low;
    logic [PAIR_W-PAIR_LOW_W-1:0] high_plain;
    logic [PAIR_W-PAIR_LOW_W-1:0] high_raised;
    sum_1 = first ^ second ^ third;
    carry_1 = ((first & second) | (first & third) | (second & third)) << 1;
    sum_2 = sum_1 ^ carry_1 ^ fourth;
    carry_2 = ((sum_1 & carry_1) | (sum_1 & fourth) | (carry_1 & fourth)) << 1;
    low = {1'b0, sum_2[PAIR_LOW_W-1:0]} + {1'b0, carry_2[PAIR_LOW_W-1:0]};
    high_plain = sum_2[PAIR_W-1:PAIR_LOW_W] + carry_2[PAIR_W-1:PAIR_LOW_W];
    high_raised = sum_2[PAIR_W-1:PAIR_LOW_W] + carry_2[PAIR_W-1:PAIR_LOW_W] + 1'b1;
    return {low[PAIR_LOW_W] ? high_raised : high_plain, low[PAIR_LOW_W-1:0]};
  endfunction

  // Join the parts of each error half. Each join reads only its own half of
  // the parts.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PAIR_W-2:0] low_pair(parts_t parts);
    return (PAIR_W - 1)'(pair_sum(
        pair_t'(parts.e0_g0),
        pair_t'(parts.e0_g1) << GAIN_HALF_W,
        pair_t'(parts.e1_g0) << ERR_QUARTER_W,
        pair_t'(parts.e1_g1) << (ERR_QUARTER_W + GAIN_HALF_W)
    ));
  endfunction

  function automatic pair_t high_pair(parts_t parts);
    return pair_sum(
        pair_t'(parts.e2_g0),
        pair_t'(parts.e2_g1) << GAIN_HALF_W,
        pair_t'(parts.e3_g0) <<< ERR_QUARTER_W,
        pair_t'(parts.e3_g1) <<< (ERR_QUARTER_W + GAIN_HALF_W)
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The synthesized adders ripple, and a 32-bit ripple misses the cycle at the
  // slow corner. Add the halves side by side and pick the upper half by the
  // lower carry.
  function automatic sum_t split_add(sum_t left, sum_t right, logic carry_in);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high_no_carry;
    logic [HALF_W-1:0] high_carry;
    low = {1'b0, left[HALF_W-1:0]} + {1'b0, right[HALF_W-1:0]} + (HALF_W + 1)'(carry_in);
    high_no_carry = left[SUM_W-1:HALF_W] + right[SUM_W-1:HALF_W];
    high_carry = left[SUM_W-1:HALF_W] + right[SUM_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carry : high_no_carry, low[HALF_W-1:0]};
  endfunction

  // Join the pair sums of one product in the same way. The low pair's upper
  // bits meet the high pair's lower bits in one segment, and the high pair's
  // upper bits take its carry by a select.
  function automatic prod_t join_pairs(pair_t high, logic [PAIR_W-2:0] low);
    logic [ERR_HALF_W:0] middle;
    logic [PAIR_W-ERR_HALF_W-1:0] top;
    middle = {1'b0, high[ERR_HALF_W-1:0]} + (ERR_HALF_W + 1)'(low[PAIR_W-2:ERR_HALF_W]);
    top = middle[ERR_HALF_W] ? high[PAIR_W-1:ERR_HALF_W] + 1'b1 : high[PAIR_W-1:ERR_HALF_W];
    return prod_t'({top, middle[ERR_HALF_W-1:0], low[ERR_HALF_W-1:0]});
  endfunction

  // Reduce limit - meas - delta to two rows, then one split add. The two
  // increments of the negations go in as bit 0 of the carry row and as the
  // carry in.
  function automatic err_t error(budget_t limit, budget_t meas, logic signed [PKG_POWER_W:0] delta);
    err_t row_limit;
    err_t row_meas;
    err_t row_delta;
    err_t row_sum;
    logic [ERR_W-2:0] majority;
    err_t row_carry;
    row_limit = err_t'({2'b00, limit});
    row_meas = ~err_t'({2'b00, meas});
    row_delta = ~err_t'(delta);
    row_sum = row_limit ^ row_meas ^ row_delta;
    majority = (ERR_W - 1)'((row_limit & row_meas) | (row_limit & row_delta) | (row_meas & row_delta));
    row_carry = {majority, 1'b1};
    return err_t'(split_add(sum_t'(row_sum), sum_t'(row_carry), 1'b1));
  endfunction

  // Saturating to 31 bits never changes a result, because every clamp
  // below is to a range inside [0, 2^30 - 1].
  function automatic term_t saturate(scaled_t value);
    logic fits;
    fits = (value[SCALED_W-1:TERM_W-1] == '0) || (value[SCALED_W-1:TERM_W-1] == '1);
    if (fits) return term_t'(value);
    if (value[SCALED_W-1]) return {1'b1, {(TERM_W - 1) {1'b0}}};
    return {1'b0, {(TERM_W - 1) {1'b1}}};
  endfunction

  // Advance valids and scope tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    scope_q <= {scope_q[DEPTH-2:0], in_scope};
  end

  // Register the selected operands
  always_ff @(posedge clk) begin
    s1_thermal <= in_thermal;
    s1_limit <= in_limit;
    s1_meas <= in_meas;
    s1_delta <= in_delta;
    s1_kp <= in_kp;
    s1_ki <= in_ki;
    s1_max <= in_max;
    s1_integ <= in_integ;
    s1_block_up <= in_block_up;
    s1_block_down <= in_block_down;
    s1_clamp <= in_clamp;
    s1_priced <= in_priced;
    s1_moves <= in_moves;
    s1_package <= in_package;
  end

  // Stage 1: error, integrator ceiling. A saturated scope's upward step is
  // dropped here, because its integrator is set to the ceiling in stage 5.
  // While a rail's or core's moves are used up, the ceiling is the higher of
  // the integrator and the priced sum, so the integrator rises no further
  // than what the cores were given and is never pulled down to it.
  logic priced_below_max;
  logic integ_below_max;
  logic integ_below_priced;
  budget_t ceiling;

  always_comb begin
    priced_below_max = s1_priced < s1_max;
    integ_below_max = s1_integ < s1_max;
    integ_below_priced = s1_integ < s1_priced;
    ceiling = s1_max;
    if (s1_clamp || (s1_moves && !s1_package && integ_below_priced)) begin
      if (priced_below_max) ceiling = s1_priced;
    end else if (s1_moves && !s1_package) begin
      if (integ_below_max) ceiling = s1_integ;
    end
  end

  always_ff @(posedge clk) begin
    s2_err <= error(s1_limit, s1_meas, s1_delta);
    s2_integ_max <= ceiling;
    s2_limit <= s1_limit;
    s2_climb <= s1_package && s1_moves && !s1_clamp && (s1_integ < s1_max) && (s1_limit < s1_max);
    s2_lead <= !s1_package && !s1_thermal && !s1_clamp && !s1_moves && (s1_kp != '0);
    s2_lead_top <= {1'b0, s1_priced} + (BUDGET_W + 1)'(s1_priced >> 3);
    s2_thermal <= s1_thermal;
    s2_kp <= s1_kp;
    s2_ki <= s1_ki;
    s2_max <= s1_max;
    s2_integ <= s1_integ;
    s2_block_up <= s1_block_up || s1_clamp;
    s2_block_down <= s1_block_down;
    s2_clamp <= s1_clamp;
  end

  // Stage 2: error halves times gain halves. With both gains 0 the integrator
  // and its ceiling are the max. With only ki 0 the step is 0 and the usual
  // rule applies, so a saturated scope still takes its priced sum. While the
  // package climbs with its moves used up and the error is above an eighth
  // of the set point, the integrator may rise to the set point. A rail with
  // a proportional gain and its moves not used up may rise to its priced sum
  // plus an eighth of it, and is never pulled down to that.
  logic lead_over_integ;
  logic lead_over_ceiling;
  logic integ_over_ceiling;

  assign lead_over_integ = s2_lead_top > {1'b0, s2_integ};
  assign lead_over_ceiling = s2_lead_top > {1'b0, s2_integ_max};
  assign integ_over_ceiling = s2_integ > s2_integ_max;

  always_ff @(posedge clk) begin
    s3_prop <= multiply(s2_err, s2_kp);
    s3_step <= multiply(s2_err, s2_ki);
    s3_thermal <= s2_thermal;
    s3_max <= s2_max;
    s3_integ <= ({s2_kp, s2_ki} == '0) ? s2_max : s2_integ;
    if ({s2_kp, s2_ki} == '0) s3_integ_max <= s2_max;
    else if (s2_climb && (s2_err > err_t'({2'b00, s2_limit >> 3})))
      s3_integ_max <= (s2_integ > s2_limit) ? s2_integ : s2_limit;
    else if (s2_lead && lead_over_integ)
      s3_integ_max <= lead_over_ceiling ? s2_integ_max : budget_t'(s2_lead_top);
    else if (s2_lead) s3_integ_max <= integ_over_ceiling ? s2_integ_max : s2_integ;
    else s3_integ_max <= s2_integ_max;
    s3_block_up <= s2_block_up;
    s3_block_down <= s2_block_down;
    s3_clamp <= s2_clamp;
  end

  // Stage 3: add the partial products of each error half
  always_ff @(posedge clk) begin
    s4_prop_low <= low_pair(s3_prop);
    s4_prop_high <= high_pair(s3_prop);
    s4_step_low <= low_pair(s3_step);
    s4_step_high <= high_pair(s3_step);
    s4_thermal <= s3_thermal;
    s4_max <= s3_max;
    s4_integ <= s3_integ;
    s4_integ_max <= s3_integ_max;
    s4_block_up <= s3_block_up;
    s4_block_down <= s3_block_down;
    s4_clamp <= s3_clamp;
  end

  // Stage 4: join the halves and scale to budget units
  assign prop_product = join_pairs(s4_prop_high, s4_prop_low);
  assign step_product = join_pairs(s4_step_high, s4_step_low);

  // Temperature errors are in quarter degrees against gains in W/C, so they
  // move up by 6 bits where package and rail terms move down by 8.
  assign prop_scaled = s4_thermal ? scaled_t'(prop_product <<< THERM_SHIFT)
                                  : scaled_t'(prop_product >>> GAIN_FRAC);
  assign step_scaled = s4_thermal ? scaled_t'(step_product <<< THERM_SHIFT)
                                  : scaled_t'(step_product >>> GAIN_FRAC);

  always_ff @(posedge clk) begin
    s5_prop <= prop_scaled;
    s5_step <= step_scaled;
    s5_max <= s4_max;
    s5_integ <= s4_integ;
    s5_integ_max <= s4_integ_max;
    s5_block_up <= s4_block_up;
    s5_block_down <= s4_block_down;
    s5_clamp <= s4_clamp;
  end

  // Stage 5: saturate, drop a step toward further saturation, and start a
  // saturated scope whose step is not negative from its ceiling
  assign prop_term = saturate(s5_prop);
  assign track_priced = s5_clamp && !s5_step[SCALED_W-1];

  always_comb begin
    step_term = saturate(s5_step);
    if (s5_step[SCALED_W-1] ? s5_block_down : s5_block_up) begin
      step_term = '0;
    end
  end

  always_ff @(posedge clk) begin
    s6_prop <= prop_term;
    s6_step <= step_term;
    s6_max <= s5_max;
    s6_integ <= track_priced ? s5_integ_max : s5_integ;
    s6_integ_max <= s5_integ_max;
  end

  // Stage 6: integrate
  always_ff @(posedge clk) begin
    s7_sum <= split_add(sum_t'({1'b0, s6_integ}), sum_t'(s6_step), 1'b0);
    s7_prop <= s6_prop;
    s7_max <= s6_max;
    s7_integ_max <= s6_integ_max;
  end

  // Stage 7: clamp the integrator. While the scope is saturated its ceiling is
  // the allocator's priced sum, so that power the cores cannot draw is not
  // kept for a mass wake.
  always_ff @(posedge clk) begin
    if (s7_sum[SUM_W-1]) begin
      s8_integ <= '0;
    end else if (s7_sum > sum_t'({1'b0, s7_integ_max})) begin
      s8_integ <= s7_integ_max;
    end else begin
      s8_integ <= budget_t'(s7_sum);
    end
    s8_prop <= s7_prop;
    s8_max  <= s7_max;
  end

  // Stage 8: proportional plus integral
  always_ff @(posedge clk) begin
    s9_sum <= split_add(sum_t'(s8_prop), sum_t'({1'b0, s8_integ}), 1'b0);
    s9_max <= s8_max;
  end

  // Stage 9: clamp the output
  always_comb begin
    out_high = s9_sum >= sum_t'({1'b0, s9_max});
    out_low  = s9_sum[SUM_W-1] || (s9_sum == '0);
    if (s9_sum[SUM_W-1]) begin
      out_value = '0;
    end else if (out_high) begin
      out_value = s9_max;
    end else begin
      out_value = budget_t'(s9_sum);
    end
  end

  assign integ_valid = valid_q[7];
  assign integ_scope = scope_q[7];
  assign integ_value = s8_integ;

  assign out_valid   = valid_q[8];
  assign out_scope   = scope_q[8];

endmodule
