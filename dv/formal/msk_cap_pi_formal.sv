// Capping PI step proof harness

module msk_cap_pi_formal
  import msk_pkg::*;
#(
    parameter int unsigned SCOPE_W = 5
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
    input logic in_package
);

  localparam int unsigned INTEG_LAG = 8;
  localparam int unsigned WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic integ_valid;
  logic [SCOPE_W-1:0] integ_scope;
  budget_t integ_value;
  logic out_valid;
  logic [SCOPE_W-1:0] out_scope;
  budget_t out_value;
  logic out_high;
  logic out_low;

  msk_cap_pi #(
      .SCOPE_W(SCOPE_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_scope(in_scope),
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
      .integ_scope(integ_scope),
      .integ_value(integ_value),
      .out_valid(out_valid),
      .out_scope(out_scope),
      .out_value(out_value),
      .out_high(out_high),
      .out_low(out_low)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Thermal slots carry temperature codes, as the capping loop issues them
  always_comb begin
    if (in_thermal) begin
      assume (in_limit < BUDGET_W'(1 << TEMP_W));
      assume (in_meas < BUDGET_W'(1 << TEMP_W));
      assume (in_delta == '0);
    end
  end

  // Error and integral step of the issued slot, computed wide
  wide_t   error_wide;
  wide_t   step_wide;
  logic    hold_max;
  logic    track_priced;
  logic    held;
  budget_t ceiling;

  assign error_wide = wide_t'(in_limit) - wide_t'(in_meas) - wide_t'(in_delta);
  assign step_wide  = in_thermal ? (error_wide * wide_t'(in_ki)) <<< 6 : (error_wide * wide_t'(in_ki)) >>> GAIN_FRAC;

  // Classify the slot by the anti-windup rule. With a nonzero ki the step has
  // the sign of the error, and without ki it is 0, so the classes need no
  // product.
  assign hold_max = (in_kp == '0) && (in_ki == '0);
  assign track_priced = !hold_max && in_clamp && ((in_ki == '0) || (error_wide >= 0));
  assign held = !hold_max && !track_priced && ((in_ki == '0) || (error_wide == 0) ||
      ((error_wide > 0) && in_block_up) || ((error_wide < 0) && in_block_down));

  // Integrator range of the slot, unless both gains are 0. A clamped slot
  // is bounded by its priced sum. While the moves are used up, the package
  // more than an eighth below its set point is bounded by the higher of its
  // integrator and the set point, and a rail or core slot by the higher of
  // its integrator and its priced sum. Otherwise a rail slot with a
  // proportional gain is bounded by the higher of its integrator and its
  // priced sum plus an eighth.
  wide_t lead_top;

  assign lead_top = wide_t'(in_priced) + wide_t'(in_priced >> 3);

  always_comb begin
    ceiling = in_max;
    if (!hold_max && in_clamp) begin
      if (in_priced < in_max) ceiling = in_priced;
    end else if (!hold_max && in_moves && in_package && (in_integ < in_max) && (in_limit < in_max) &&
                 (error_wide > (wide_t'(in_limit) >>> 3))) begin
      ceiling = (in_integ > in_limit) ? in_integ : in_limit;
    end else if (!hold_max && in_moves && !in_package) begin
      ceiling = (in_integ > in_priced) ? in_integ : in_priced;
      if (ceiling > in_max) ceiling = in_max;
    end else if (!hold_max && !in_clamp && !in_package && !in_thermal && (in_kp != '0)) begin
      if (wide_t'(in_integ) >= lead_top) ceiling = (in_integ > in_max) ? in_max : in_integ;
      else if (lead_top < wide_t'(in_max)) ceiling = budget_t'(lead_top);
    end
  end

  // Shadow the slots through the pipeline
  logic [INTEG_LAG-1:0] shadow_valid;
  logic [INTEG_LAG-1:0] shadow_up;
  logic [INTEG_LAG-1:0] shadow_down;
  logic [INTEG_LAG-1:0] shadow_progress_up;
  logic [INTEG_LAG-1:0] shadow_progress_down;
  logic [INTEG_LAG-1:0] shadow_floored;
  logic [INTEG_LAG-1:0] shadow_hold_max;
  logic [INTEG_LAG-1:0] shadow_track;
  logic [INTEG_LAG-1:0] shadow_held;
  logic [INTEG_LAG-1:0] shadow_bounded;
  logic [INTEG_LAG-1:0][SCOPE_W-1:0] shadow_scope;
  budget_t [INTEG_LAG-1:0] shadow_integ;
  budget_t [INTEG_LAG-1:0] shadow_max;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[INTEG_LAG-2:0], in_valid};
    end
    shadow_up <= {shadow_up[INTEG_LAG-2:0], (error_wide > 0) && !in_block_up};
    shadow_down <= {shadow_down[INTEG_LAG-2:0], (error_wide < 0) && !in_block_down && (in_ki != '0)};
    shadow_progress_up <= {shadow_progress_up[INTEG_LAG-2:0], step_wide >= 1};
    shadow_progress_down <= {shadow_progress_down[INTEG_LAG-2:0], step_wide <= -1};
    shadow_floored <= {shadow_floored[INTEG_LAG-2:0], in_block_down};
    shadow_hold_max <= {shadow_hold_max[INTEG_LAG-2:0], hold_max};
    shadow_track <= {shadow_track[INTEG_LAG-2:0], track_priced};
    shadow_held <= {shadow_held[INTEG_LAG-2:0], held};
    shadow_bounded <= {shadow_bounded[INTEG_LAG-2:0],
                       !hold_max && !in_clamp && in_moves && !in_package && (in_priced < in_max)};
    shadow_scope <= {shadow_scope[INTEG_LAG-2:0], in_scope};
    shadow_integ <= {shadow_integ[INTEG_LAG-2:0], in_integ};
    shadow_max <= {shadow_max[INTEG_LAG-2:0], ceiling};
  end

  budget_t slot_integ;
  budget_t slot_max;
  budget_t slot_start;

  assign slot_integ = shadow_integ[INTEG_LAG-1];
  assign slot_max   = shadow_max[INTEG_LAG-1];
  assign slot_start = (slot_integ > slot_max) ? slot_max : slot_integ;

  // A slot without gains stays at max, a saturated slot whose step is not
  // negative takes its ceiling, and a slot whose step is 0 or dropped keeps
  // its clamped start. Integration toward the range is never blocked,
  // floored or not.
  always_comb begin
    if (rst_n && !init_q) begin
      assert (integ_valid == shadow_valid[INTEG_LAG-1]);
      if (integ_valid) begin
        assert (integ_scope == shadow_scope[INTEG_LAG-1]);
        assert (integ_value <= slot_max);
        if (shadow_hold_max[INTEG_LAG-1]) assert (integ_value == slot_max);
        if (shadow_track[INTEG_LAG-1]) assert (integ_value == slot_max);
        if (shadow_held[INTEG_LAG-1]) assert (integ_value == slot_start);
        if (shadow_up[INTEG_LAG-1]) begin
          assert (integ_value >= slot_start);
          if (shadow_progress_up[INTEG_LAG-1] && (slot_integ < slot_max)) begin
            assert (integ_value > slot_integ);
          end
        end
        if (shadow_down[INTEG_LAG-1]) begin
          assert (integ_value <= slot_start);
          if (shadow_progress_down[INTEG_LAG-1] && (slot_integ != '0) && (slot_integ <= slot_max)) begin
            assert (integ_value < slot_integ);
          end
        end
      end
    end
  end

  // Reach a floored slot that still integrates upward, and a rail or core
  // slot whose rise stops at its priced sum
  always_comb begin
    if (rst_n && !init_q) begin
      cover (integ_valid && shadow_floored[INTEG_LAG-1] && shadow_up[INTEG_LAG-1] &&
             (integ_value > slot_integ));
      cover (integ_valid && shadow_bounded[INTEG_LAG-1] && shadow_up[INTEG_LAG-1] &&
             (integ_value > slot_integ) && (integ_value == slot_max));
    end
  end

endmodule
