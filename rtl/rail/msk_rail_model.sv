// Rail model

module msk_rail_model
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    msk_cfg_if.rail cfg,
    msk_est_if.consumer est,
    msk_opstate_if.consumer opstate,
    msk_railstate_if.model rail,
    msk_status_if.rail status
);

  localparam int unsigned FRAME_W = $clog2(RM_STEP_CYCLES);
  localparam int unsigned RAIL_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned CORES_PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CEILING_LEVELS = $clog2(CORES_PER_RAIL);
  localparam int unsigned UPDATE_STAGES = 4;
  localparam int unsigned VMIN_DELAY = UPDATE_STAGES - CEILING_LEVELS;
  localparam logic [RM_STEP_CYCLES-1:0] SLOTS = RM_STEP_CYCLES'((64'd1 << NUM_RAILS) - 1);

  typedef logic signed [RM_STATE_W-1:0] state_t;

  // Frame and coefficient sets
  logic [FRAME_W-1:0] frame_q;
  logic apply_pending_q;
  logic copy;
  rm_coef_t [NUM_RAILS-1:0][RM_TERMS-1:0] active_q;

  // Per rail state and the samples of its last step
  state_t [NUM_RAILS-1:0] voltage_q;
  state_t [NUM_RAILS-1:0] current_q;
  rail_current_t [NUM_RAILS-1:0] load_prev_q;
  vrail_t [NUM_RAILS-1:0] setpoint_prev_q;

  // Outputs
  logic [NUM_RAILS-1:0] valid_q;
  logic [NUM_RAILS-1:0] overflow_q;
  vrail_t [NUM_RAILS-1:0] code_q;
  vdiff_t [NUM_RAILS-1:0] droop_q;
  vdiff_t [NUM_RAILS-1:0] margin_q;

  // Selection of the stepped rail
  logic step;
  logic [RAIL_W-1:0] rail_index;
  level_t [NUM_RAILS-1:0][CORES_PER_RAIL-1:0] rail_ceiling;
  vrail_t setpoint_now;
  vrail_t setpoint_prev;
  logic [VDIFF_W-1:0] setpoint_delta;
  vcode_t [CORES_PER_RAIL-1:0] core_vmin;

  // The set-point difference is exact in 17 bits, so its carry out is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic setpoint_delta_carry;
  // verilator lint_on UNUSEDSIGNAL

  // Stage 1 operands, not reset: only read behind s1_valid
  logic s1_valid;
  logic [RAIL_W-1:0] s1_rail;
  state_t s1_voltage;
  state_t s1_current;
  rail_current_t s1_load;
  vrail_t s1_setpoint;
  logic signed [VDIFF_W-1:0] s1_setpoint_delta;
  vrail_t s1_setpoint_now;
  logic s1_enable;
  rm_coef_t [RM_TERMS-1:0] s1_coef;
  logic [RM_HORIZON_W-1:0] s1_horizon;
  level_t [CORES_PER_RAIL-1:0] s1_ceiling;
  vcode_t [CORES_PER_RAIL-1:0] s1_vmin;

  // Operands of the output stages, delayed to the end of the update
  state_t s2_previous;
  state_t s3_previous;
  state_t s4_previous;
  state_t s5_previous;
  logic [RM_HORIZON_W-1:0] s2_horizon;
  logic [RM_HORIZON_W-1:0] s3_horizon;
  logic [RM_HORIZON_W-1:0] s4_horizon;
  logic [RM_HORIZON_W-1:0] s5_horizon;
  vcode_t vmin_delay[VMIN_DELAY+1];

  // Update results in the last update stage
  logic update_valid;
  logic [RAIL_W-1:0] update_rail;
  state_t update_voltage;
  state_t update_current;
  logic update_overflow;
  vrail_t update_setpoint_now;

  // Output stage results
  logic output_valid;
  logic [RAIL_W-1:0] output_rail;
  vrail_t output_code;
  vdiff_t output_droop;
  vdiff_t output_margin;
  logic output_overflow;

  // Frame counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_q + 1'b1;
    end
  end

  assign step = SLOTS[frame_q];
  assign rail_index = RAIL_W'(frame_q);

  // Copy every shadow coefficient at the first frame start after an apply
  assign copy = apply_pending_q && frame_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
      active_q <= '0;
    end else begin
      apply_pending_q <= cfg.rm_apply || (apply_pending_q && !copy);
      if (copy) begin
        active_q <= cfg.rm_coef;
      end
    end
  end

  // Select the stepped rail's samples, state and coefficients
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_ceiling
    for (genvar core = 0; core < CORES_PER_RAIL; core++) begin : g_core
      assign rail_ceiling[r][core] = opstate.ceiling[r*CORES_PER_RAIL+core];
    end
  end

  assign setpoint_now  = opstate.vforce[rail_index];
  assign setpoint_prev = setpoint_prev_q[rail_index];

  msk_rail_add #(
      .WIDTH(VDIFF_W)
  ) u_setpoint_delta (
      .left({1'b0, setpoint_now}),
      .right(~{1'b0, setpoint_prev}),
      .carry_in(1'b1),
      .sum(setpoint_delta),
      .carry_out(setpoint_delta_carry)
  );

  always_comb begin
    for (int core = 0; core < CORES_PER_RAIL; core++) begin
      core_vmin[core] = cfg.op_vmin[rail_ceiling[rail_index][core]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= step;
    end
  end

  always_ff @(posedge clk) begin
    s1_rail <= rail_index;
    s1_voltage <= voltage_q[rail_index];
    s1_current <= current_q[rail_index];
    s1_load <= load_prev_q[rail_index];
    s1_setpoint <= setpoint_prev;
    s1_setpoint_delta <= setpoint_delta;
    s1_setpoint_now <= setpoint_now;
    s1_enable <= cfg.rm_enable;
    s1_coef <= active_q[rail_index];
    s1_horizon <= cfg.rm_horizon;
    s1_ceiling <= rail_ceiling[rail_index];
    s1_vmin <= core_vmin;
  end

  // Keep the samples for the rail's next step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_prev_q <= '0;
      setpoint_prev_q <= '0;
    end else if (step) begin
      load_prev_q[rail_index] <= est.rail_current[rail_index];
      setpoint_prev_q[rail_index] <= setpoint_now;
    end
  end

  // State update
  msk_rail_update #(
      .RAIL_W(RAIL_W)
  ) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s1_valid),
      .in_rail(s1_rail),
      .in_voltage(s1_voltage),
      .in_current(s1_current),
      .in_load(s1_load),
      .in_setpoint(s1_setpoint),
      .in_setpoint_delta(s1_setpoint_delta),
      .in_setpoint_now(s1_setpoint_now),
      .in_enable(s1_enable),
      .in_coef(s1_coef),
      .out_valid(update_valid),
      .out_rail(update_rail),
      .out_voltage(update_voltage),
      .out_current(update_current),
      .out_overflow(update_overflow),
      .out_setpoint_now(update_setpoint_now)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      voltage_q <= '0;
      current_q <= '0;
    end else if (update_valid) begin
      voltage_q[update_rail] <= update_voltage;
      current_q[update_rail] <= update_current;
    end
  end

  // Table voltage of the rail's fastest core
  msk_rail_ceiling #(
      .LEAVES(CORES_PER_RAIL)
  ) u_ceiling (
      .clk(clk),
      .in_level(s1_ceiling),
      .in_vmin(s1_vmin),
      .out_vmin(vmin_delay[0])
  );

  for (genvar delay = 0; delay < VMIN_DELAY; delay++) begin : g_vmin_delay
    always_ff @(posedge clk) begin
      vmin_delay[delay+1] <= vmin_delay[delay];
    end
  end

  always_ff @(posedge clk) begin
    s2_previous <= s1_voltage;
    s3_previous <= s2_previous;
    s4_previous <= s3_previous;
    s5_previous <= s4_previous;
    s2_horizon  <= s1_horizon;
    s3_horizon  <= s2_horizon;
    s4_horizon  <= s3_horizon;
    s5_horizon  <= s4_horizon;
  end

  // Voltage, droop and margin
  msk_rail_extrapolate #(
      .RAIL_W(RAIL_W)
  ) u_extrapolate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(update_valid),
      .in_rail(update_rail),
      .in_voltage(update_voltage),
      .in_previous(s5_previous),
      .in_setpoint_now(update_setpoint_now),
      .in_horizon(s5_horizon),
      .in_vmin(vmin_delay[VMIN_DELAY]),
      .in_overflow(update_overflow),
      .out_valid(output_valid),
      .out_rail(output_rail),
      .out_voltage(output_code),
      .out_droop(output_droop),
      .out_margin(output_margin),
      .out_overflow(output_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      overflow_q <= '0;
      code_q <= '0;
      droop_q <= '0;
      margin_q <= '0;
    end else begin
      valid_q <= '0;
      overflow_q <= '0;
      if (output_valid) begin
        valid_q[output_rail] <= 1'b1;
        overflow_q[output_rail] <= output_overflow;
        code_q[output_rail] <= output_code;
        droop_q[output_rail] <= output_droop;
        margin_q[output_rail] <= output_margin;
      end
    end
  end

  assign rail.valid = valid_q;
  assign rail.voltage = code_q;
  assign rail.droop = droop_q;
  assign rail.margin = margin_q;
  assign rail.apply_pending = apply_pending_q;
  assign status.rm_overflow_set = overflow_q;

endmodule
