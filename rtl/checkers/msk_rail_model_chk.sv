// Rail model checker

module msk_rail_model_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(RM_STEP_CYCLES)-1:0] frame,
    input logic apply,
    input logic apply_pending,
    input rm_coef_t [NUM_RAILS-1:0][RM_TERMS-1:0] active,
    input logic step_valid,
    input logic [((NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1)-1:0] step_rail,
    input rm_coef_t [RM_TERMS-1:0] step_coef,
    input logic [NUM_RAILS-1:0] valid,
    input vrail_t [NUM_RAILS-1:0] voltage,
    input vdiff_t [NUM_RAILS-1:0] droop,
    input vdiff_t [NUM_RAILS-1:0] margin,
    input logic [NUM_RAILS-1:0] overflow_set,
    input logic [NUM_RAILS-1:0][RM_STATE_W-1:0] state_voltage,
    input logic [NUM_RAILS-1:0][RM_STATE_W-1:0] state_current
);

  localparam int unsigned FRAME_W = $clog2(RM_STEP_CYCLES);
  localparam int unsigned OUTPUT_DELAY = 11;
  localparam logic [RM_STATE_W-1:0] STATE_MIN = {1'b1, {(RM_STATE_W - 1) {1'b0}}};
  localparam logic [RM_STATE_W-1:0] STATE_MAX = {1'b0, {(RM_STATE_W - 1) {1'b1}}};

  logic out_of_reset_q;
  logic copy_q;
  rm_coef_t [NUM_RAILS-1:0][RM_TERMS-1:0] active_prev;

  // Keep last cycle's values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      copy_q <= apply_pending && frame == '0;
    end
    active_prev <= active;
  end

  // Coefficient sets
  step_uses_active_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid |-> step_coef == active_prev[step_rail]);

  active_set_changes_only_at_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_of_reset_q && active != active_prev |-> copy_q);

  pending_set_by_apply :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> apply_pending);

  pending_clears_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_pending && frame == '0 && !apply |=> !apply_pending);

  pending_held_until_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_pending && frame != '0 |=> apply_pending);

  pending_only_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !apply_pending && !apply |=> !apply_pending);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    // Outputs once per step, a fixed delay after the sample
    valid_in_own_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[r] |-> frame == FRAME_W'(r + OUTPUT_DELAY));

    valid_once_per_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[r] |=> !valid[r] [* RM_STEP_CYCLES - 1] ##1 valid[r]);

    outputs_hold_between_steps :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !valid[r] |-> $stable(
        voltage[r]
    ) && $stable(
        droop[r]
    ) && $stable(
        margin[r]
    ));

    // An overflow pulse comes with the step's outputs and a clamped state
    overflow_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) overflow_set[r] |-> valid[r]);

    overflow_only_when_clamped :
    assert property (@(posedge clk) disable iff (!rst_n)
      overflow_set[r] |->
        state_voltage[r] == STATE_MIN || state_voltage[r] == STATE_MAX ||
        state_current[r] == STATE_MIN || state_current[r] == STATE_MAX);
  end

endmodule

bind msk_rail_model msk_rail_model_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_rail_model_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame(frame_q),
    .apply(cfg.rm_apply),
    .apply_pending(apply_pending_q),
    .active(active_q),
    .step_valid(s1_valid),
    .step_rail(s1_rail),
    .step_coef(s1_coef),
    .valid(valid_q),
    .voltage(code_q),
    .droop(droop_q),
    .margin(margin_q),
    .overflow_set(overflow_q),
    .state_voltage(voltage_q),
    .state_current(current_q)
);
