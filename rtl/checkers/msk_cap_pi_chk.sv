// Capping PI checker

module msk_cap_pi_chk
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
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
    input logic integ_valid,
    input budget_t integ_value
);

  localparam int unsigned INTEG_LAG = 8;
  localparam int unsigned WIDE_W = BUDGET_W + GAIN_W + 8;

  typedef logic signed [WIDE_W-1:0] wide_t;

  wide_t error_wide;
  wide_t step_wide;
  wide_t kept_step;
  logic push_up;
  logic push_down;
  logic step_up;
  logic step_down;
  logic hold_max;
  logic track_priced;
  budget_t ceiling;
  wide_t lead_top;
  budget_t start_value;
  wide_t integrated;
  budget_t expected;

  // Error, integral step and ceiling of the slot
  assign error_wide = in_thermal ? wide_t'(in_limit) - wide_t'(in_meas)
      : wide_t'(in_limit) - wide_t'(in_meas) - wide_t'(in_delta);
  assign step_wide = in_thermal ? (error_wide * wide_t'(in_ki)) <<< 6
      : (error_wide * wide_t'(in_ki)) >>> GAIN_FRAC;
  assign hold_max = (in_kp == '0) && (in_ki == '0);
  assign track_priced = in_clamp && (step_wide >= 0);
  // A rail with a proportional gain and its moves not used up rises no
  // further than its priced sum plus an eighth
  assign lead_top = wide_t'(in_priced) + (wide_t'(in_priced) >>> 3);
  always_comb begin
    ceiling = in_max;
    if (!hold_max && in_clamp) begin
      if (in_priced < in_max) ceiling = in_priced;
    end else if (!hold_max && in_moves && in_package && (in_integ < in_max) && (in_limit < in_max) &&
                 (error_wide > (wide_t'(in_limit) >>> 3))) begin
      ceiling = (in_integ > in_limit) ? in_integ : in_limit;
    end else if (!hold_max && in_moves && !in_package) begin
      if (in_integ < in_priced) ceiling = (in_priced < in_max) ? in_priced : in_max;
      else if (in_integ < in_max) ceiling = in_integ;
    end else if (!hold_max && !in_package && !in_thermal && (in_kp != '0)) begin
      if (wide_t'(in_integ) < lead_top) ceiling = (lead_top < wide_t'(in_max)) ? budget_t'(lead_top) : in_max;
      else if (in_integ < in_max) ceiling = in_integ;
    end
  end
  assign start_value = (in_integ > ceiling) ? ceiling : in_integ;

  // Integrator of the slot by the anti-windup rule
  assign kept_step = ((step_wide > 0) && in_block_up) || ((step_wide < 0) && in_block_down) ? '0
      : step_wide;
  assign integrated = wide_t'(in_integ) + kept_step;

  always_comb begin
    if (hold_max) expected = in_max;
    else if (track_priced) expected = ceiling;
    else if (integrated < 0) expected = '0;
    else if (integrated > wide_t'(ceiling)) expected = ceiling;
    else expected = budget_t'(integrated);
  end

  integ_follows_rule :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid |-> ##INTEG_LAG integ_valid && integ_value == $past(
      expected, INTEG_LAG
  ));

  // Slots that integrate toward the range. Without ki a saturated slot may
  // rise to its priced sum on a negative error, so only nonzero ki pushes down.
  assign push_up = (error_wide > 0) && !in_block_up;
  assign push_down = (error_wide < 0) && !in_block_down && (in_ki != '0);
  assign step_up = push_up && (step_wide >= 1) && (in_integ < ceiling);
  assign step_down = push_down && (step_wide <= -1) && (in_integ != '0) && (in_integ <= ceiling);

  // Integration toward the range is never blocked, also while floored
  integ_never_falls_up :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && push_up |-> ##INTEG_LAG integ_valid && integ_value >= $past(
      start_value, INTEG_LAG
  ));

  integ_never_rises_down :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && push_down |-> ##INTEG_LAG integ_valid && integ_value <= $past(
      start_value, INTEG_LAG
  ));

  integ_rises_up :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && step_up |-> ##INTEG_LAG integ_value > $past(
      in_integ, INTEG_LAG
  ));

  integ_falls_down :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && step_down |-> ##INTEG_LAG integ_value < $past(
      in_integ, INTEG_LAG
  ));

  integ_within_max :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid |-> ##INTEG_LAG integ_value <= $past(
      ceiling, INTEG_LAG
  ));

endmodule

bind msk_cap_pi msk_cap_pi_chk u_cap_pi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_thermal(in_thermal),
    .in_limit(in_limit),
    .in_meas(in_meas),
    .in_delta(in_delta),
    .in_kp(in_kp),
    .in_ki(in_ki),
    .in_max(in_max),
    .in_integ(in_integ),
    .in_block_up(in_block_up),
    .in_block_down(in_block_down),
    .in_clamp(in_clamp),
    .in_priced(in_priced),
    .in_moves(in_moves),
    .in_package(in_package),
    .integ_valid(integ_valid),
    .integ_value(integ_value)
);
