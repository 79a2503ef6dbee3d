// Capping floor recovery proof harness

module msk_cap_floor_formal
  import msk_pkg::*;
#(
    parameter int unsigned KI_MIN = 32,
    parameter int unsigned ERROR_MIN = 2048,
    parameter int unsigned FLOOR = 767
) (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic arm,
    input budget_t in_limit,
    input budget_t in_meas,
    input logic signed [PKG_POWER_W:0] in_delta,
    input gain_t in_kp,
    input gain_t in_ki,
    input budget_t in_max,
    input logic saturated,
    input logic floored,
    input logic package_scope,
    input budget_t priced
);

  localparam int unsigned SCOPE_W = 1;
  localparam int unsigned LATENCY = 9;
  localparam int unsigned WIDE_W = 64;

  // Smallest integration step while armed, and the step bound it gives. The
  // first armed step can be lost to a high flag left by the step before it.
  localparam int unsigned STEP_MIN = (KI_MIN * ERROR_MIN) >> GAIN_FRAC;
  localparam int unsigned STEPS_MAX = 1 + (FLOOR + STEP_MIN) / STEP_MIN;
  localparam int unsigned STEP_COUNT_W = $clog2(STEPS_MAX + 1);

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic in_valid;
  logic block_up;
  logic block_down;
  logic integ_valid;
  logic [SCOPE_W-1:0] integ_scope;
  budget_t integ_value;
  logic out_valid;
  logic [SCOPE_W-1:0] out_scope;
  budget_t out_value;
  logic out_high;
  logic out_low;

  // Scope state, kept as the capping loop keeps it
  budget_t integ_q;
  logic high_q;
  logic low_q;

  assign block_up   = saturated || high_q;
  assign block_down = floored || low_q;

  msk_cap_pi #(
      .SCOPE_W(SCOPE_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(in_valid),
      .in_scope(1'b0),
      .in_thermal(1'b0),
      .in_limit(in_limit),
      .in_meas(in_meas),
      .in_delta(in_delta),
      .in_kp(in_kp),
      .in_ki(in_ki),
      .in_max(in_max),
      .in_integ(integ_q),
      .in_block_up(block_up),
      .in_block_down(block_down),
      .in_clamp(saturated),
      .in_priced(priced),
      .in_moves(1'b0),
      .in_package(package_scope),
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

  // Track the step in flight, one step of the scope at a time
  logic [LATENCY-1:0] shadow_valid;
  logic busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[LATENCY-2:0], in_valid};
    end
  end

  assign busy = |shadow_valid;
  assign in_valid = issue && !busy;

  // Store the integrator and the output flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integ_q <= '0;
      high_q  <= 1'b0;
      low_q   <= 1'b0;
    end else begin
      if (integ_valid) integ_q <= integ_value;
      if (out_valid) begin
        high_q <= out_high;
        low_q  <= out_low;
      end
    end
  end

  // Arm at any step, from whatever state the free steps before it left
  wide_t error_wide;
  logic  armed_q;
  logic  armed_issue;

  assign error_wide  = wide_t'(in_limit) - wide_t'(in_meas) - wide_t'(in_delta);
  assign armed_issue = in_valid && (armed_q || arm);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (armed_issue) begin
      armed_q <= 1'b1;
    end
  end

  // Once armed, every step sees the raised cap. The floored flag stays free,
  // as the allocator may drop it at any step.
  always_comb begin
    if (armed_issue) begin
      assume (error_wide >= wide_t'(ERROR_MIN));
      assume (in_ki >= gain_t'(KI_MIN));
      assume (!saturated);
      assume (in_max > budget_t'(FLOOR));
      // The allocator prices at least the floors, and a rail with a
      // proportional gain rises no further than its priced sum plus an eighth
      assume (priced >= budget_t'(FLOOR));
    end
  end

  // Count armed steps until the output rises above the floor
  logic [LATENCY-1:0] shadow_armed;
  logic [STEP_COUNT_W-1:0] steps_q;
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_armed <= '0;
    end else begin
      shadow_armed <= {shadow_armed[LATENCY-2:0], armed_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_q <= '0;
      done_q  <= 1'b0;
    end else if (out_valid && shadow_armed[LATENCY-1] && !done_q) begin
      steps_q <= steps_q + 1'b1;
      done_q  <= out_value > budget_t'(FLOOR);
    end
  end

  // Pipeline timing
  always_comb begin
    if (rst_n && !init_q) begin
      assert (integ_valid == shadow_valid[LATENCY-2]);
      assert (out_valid == shadow_valid[LATENCY-1]);
      if (shadow_armed != '0) assert (armed_q);
      if (!armed_q) assert ((steps_q == '0) && !done_q);
    end
  end

  // Rise above the floor within the bound
  always_comb begin
    if (rst_n && !init_q) begin
      assert (done_q || (steps_q < STEP_COUNT_W'(STEPS_MAX)));
    end
  end

  // Invariants between steps while the output stays at or below the floor
  always_comb begin
    if (rst_n && !init_q && !busy && armed_q && !done_q) begin
      if (steps_q != '0) begin
        assert (!high_q);
        assert (integ_q <= budget_t'(FLOOR));
        assert (wide_t'(integ_q) >= (wide_t'(steps_q) - 1) * wide_t'(STEP_MIN));
      end
    end
  end

  // Reach the last step before the bound without leaving the floor
  always_comb begin
    if (rst_n && !init_q) begin
      cover (armed_q && !done_q && (steps_q == STEP_COUNT_W'(STEPS_MAX - 1)));
    end
  end

endmodule
