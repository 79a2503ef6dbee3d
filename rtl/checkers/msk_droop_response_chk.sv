// Droop response checker

module msk_droop_response_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic [NUM_CORES*DROOP_W-1:0] droop_code,
    input logic [NUM_CORES-1:0] clk_stretch,
    input logic [NUM_CORES-1:0] issue_throttle,
    input droop_t stretch_threshold,
    input droop_t stretch_release,
    input droop_t throttle_threshold,
    input droop_t throttle_release,
    input level_t [NUM_CORES-1:0] level,
    input level_t [NUM_CORES-1:0] cap,
    input logic [NUM_CORES-1:0] hold,
    input logic [NUM_CORES-1:0] active,
    input logic [NUM_CORES-1:0][ESCALATION_W-1:0] escalations,
    input logic [NUM_CORES-1:0] droop_set,
    input logic [NUM_CORES-1:0] ramp_req,
    input logic [NUM_CORES-1:0] ramp_full,
    input level_t [NUM_CORES-1:0] ramp_from,
    input level_t [NUM_CORES-1:0] ramp_to,
    input logic [NUM_CORES-1:0] ramp_grant
);

  localparam level_t CAP_OPEN = level_t'(TOP_LEVEL);

  // The previous cycle was out of reset, so every copy below is valid
  logic live_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    droop_t code;
    droop_t code_prev;
    level_t cap_prev;
    level_t level_prev;
    logic [ESCALATION_W-1:0] escalations_prev;
    logic stretch_prev;
    logic throttle_prev;
    logic granted_prev;
    logic full_prev;
    level_t from_prev;
    level_t to_prev;
    logic stretch_expected;
    logic stretch_expected_prev;
    level_t lower_prev;
    level_t escalated;
    logic quiet;
    logic waiting_prev;
    logic withdrawn_prev;

    assign code = droop_code[c*DROOP_W+:DROOP_W];

    // Keep last cycle's values
    always_ff @(posedge clk) begin
      code_prev <= code;
      cap_prev <= cap[c];
      level_prev <= level[c];
      escalations_prev <= escalations[c];
      stretch_prev <= clk_stretch[c];
      throttle_prev <= issue_throttle[c];
      granted_prev <= ramp_req[c] & ramp_grant[c];
      full_prev <= ramp_full[c];
      from_prev <= ramp_from[c];
      to_prev <= ramp_to[c];
      stretch_expected_prev <= stretch_expected;
    end

    // Reference stretch from the port code of the cycle before
    assign stretch_expected = (code_prev >= stretch_threshold) ||
        (code_prev >= throttle_threshold) || (clk_stretch[c] && code_prev >= stretch_release);

    // Quiet as the unit sees it, from the registered port code
    assign quiet = (code_prev < stretch_threshold) && (code_prev < stretch_release) &&
        (code_prev < throttle_threshold) && (code_prev < throttle_release);

    always_ff @(posedge clk) begin
      waiting_prev <= rst_n && ramp_req[c] && !ramp_grant[c];
      withdrawn_prev <= rst_n && waiting_prev && !ramp_req[c];
    end

    // Escalated cap from last cycle's cap and level
    assign lower_prev = (cap_prev < level_prev) ? cap_prev : level_prev;
    assign escalated  = (lower_prev == '0) ? '0 : lower_prev - level_t'(1);

    // Reset values, throttle and cap kept through a reset of the block alone
    reset_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      !live_q |-> !clk_stretch[c] && escalations[c] == '0 && !droop_set[c] && !ramp_req[c]);

    throttle_kept_warm :
    assert property (@(posedge clk) !rst_n && warm_rst |=> issue_throttle[c] == throttle_prev);

    throttle_cleared_cold :
    assert property (@(posedge clk) !rst_n && !warm_rst |=> !issue_throttle[c]);

    cap_kept_warm :
    assert property (@(posedge clk) !rst_n && warm_rst |=> cap[c] == cap_prev);

    cap_opened_cold :
    assert property (@(posedge clk) !rst_n && !warm_rst |=> cap[c] == CAP_OPEN);

    // Two cycles from the port to the outputs
    stretch_two_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q |-> ##1 clk_stretch[c] == stretch_expected_prev);

    stretch_on_crossing :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && (code_prev >= stretch_threshold || code_prev >= throttle_threshold) |-> ##1
        clk_stretch[c]);

    throttle_on_crossing :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && code_prev >= throttle_threshold |-> ##1 issue_throttle[c]);

    // Hysteresis
    stretch_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && clk_stretch[c] && code_prev >= stretch_release |-> ##1 clk_stretch[c]);

    throttle_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && issue_throttle[c] && code_prev >= throttle_release |-> ##1 issue_throttle[c]);

    // Throttle falls only on a throttle grant
    throttle_release_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && throttle_prev && !issue_throttle[c] |-> granted_prev && full_prev);

    // Droop cap
    cap_steady_under_stretch :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && clk_stretch[c] |-> cap[c] <= cap_prev);

    cap_rise_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && cap[c] > cap_prev |->
        granted_prev && !full_prev && cap[c] == cap_prev + level_t'(1));

    cap_fall_escalated :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && cap[c] < cap_prev |->
        stretch_prev && cap[c] == escalated &&
        (escalations[c] != escalations_prev || escalations_prev == '1));

    escalation_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q && escalations[c] != escalations_prev |->
        stretch_prev && escalations[c] == escalations_prev + 1'b1 && cap[c] == escalated);

    // Status and state copies
    droop_set_on_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q |-> droop_set[c] == (clk_stretch[c] && !stretch_prev));

    hold_is_stretch :
    assert property (@(posedge clk) disable iff (!rst_n) hold[c] == clk_stretch[c]);

    active_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      active[c] == (clk_stretch[c] || issue_throttle[c] || cap[c] != CAP_OPEN));

    // A request shows only in a quiet cycle
    request_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) ramp_req[c] |-> quiet);

    // Every grant takes effect, also in the cycle a crossing reaches the port
    throttle_grant_effect :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && ramp_grant[c] && ramp_full[c] |=> !issue_throttle[c]);

    cap_grant_effect :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && ramp_grant[c] && !ramp_full[c] && !clk_stretch[c] |=>
        cap[c] == cap_prev + level_t'(1));

    // Ramp requests held stable until granted or withdrawn, dropped after the grant
    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && !ramp_grant[c] ##1 quiet |->
        ramp_req[c] && ramp_full[c] == full_prev && ramp_from[c] == from_prev &&
          ramp_to[c] == to_prev);

    request_withdrawn :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && !ramp_grant[c] ##1 !quiet |->
        !ramp_req[c] ##1 !ramp_req[c] ##1 !ramp_req[c]);

    withdrawal_rests :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && withdrawn_prev |-> !ramp_req[c]);

    request_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && ramp_grant[c] |-> ##1 !ramp_req[c]);

    grant_with_request :
    assert property (@(posedge clk) disable iff (!rst_n) ramp_grant[c] |-> ramp_req[c]);

    throttle_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && ramp_full[c] |-> issue_throttle[c] && ramp_from[c] == ramp_to[c]);

    // A cap raise carries equal levels, so the limiter charges it nothing
    cap_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      ramp_req[c] && !ramp_full[c] |-> cap[c] < ramp_to[c] && ramp_from[c] == ramp_to[c]);
  end

endmodule

bind msk_droop_response msk_droop_response_chk #(
    .NUM_CORES(NUM_CORES)
) u_droop_response_chk (
    .clk(clk),
    .rst_n(rst_n),
    .warm_rst(warm_rst),
    .droop_code(droop_code),
    .clk_stretch(clk_stretch),
    .issue_throttle(issue_throttle),
    .stretch_threshold(cfg.stretch_threshold),
    .stretch_release(cfg.stretch_release),
    .throttle_threshold(cfg.throttle_threshold),
    .throttle_release(cfg.throttle_release),
    .level(opstate.level),
    .cap(cap.cap),
    .hold(droop.hold),
    .active(droop.active),
    .escalations(droop.escalations),
    .droop_set(status.droop_set),
    .ramp_req(ramp.req),
    .ramp_full(ramp.full),
    .ramp_from(ramp.from_level),
    .ramp_to(ramp.to_level),
    .ramp_grant(ramp.grant)
);
