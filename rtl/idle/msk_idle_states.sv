// Idle-state unit

module msk_idle_states
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_RAILS = 8
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input logic [NUM_CORES-1:0] idle_req,
    input logic [NUM_CORES-1:0] wake_event,
    input logic [NUM_CORES-1:0] ret_save_ack,
    input logic [NUM_CORES-1:0] ret_restore_ack,
    input logic [NUM_CORES-1:0] pwr_good,
    output logic [NUM_CORES-1:0] core_clk_en,
    output logic [NUM_CORES-1:0] core_iso,
    output logic [NUM_CORES-1:0] ret_save,
    output logic [NUM_CORES-1:0] ret_restore,
    output logic [NUM_CORES-1:0] pwr_sw_on,
    msk_cfg_if.idle cfg,
    msk_opstate_if.consumer opstate,
    msk_temp_if.consumer temp,
    msk_est_if.consumer est,
    msk_idle_if.idle idle,
    msk_cap_if.source cap,
    msk_ramp_if.requester ramp,
    msk_status_if.idle status
);

  timer_t timeout_limit_q;

  // Last cycle of a wait, a timeout of 0 acts as 1
  // Reset to the longest limit, so that no wait a reset of the block alone keeps can time out
  // in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) timeout_limit_q <= '1;
    else timeout_limit_q <= (cfg.idle_timeout == '0) ? '0 : cfg.idle_timeout - TIMER_W'(1);
  end

  // One state machine per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    msk_idle_core u_core (
        .clk(clk),
        .rst_n(rst_n),
        .warm_rst(warm_rst),
        .idle_req(idle_req[c]),
        .wake_event(wake_event[c]),
        .ret_save_ack(ret_save_ack[c]),
        .ret_restore_ack(ret_restore_ack[c]),
        .pwr_good(pwr_good[c]),
        .core_clk_en(core_clk_en[c]),
        .core_iso(core_iso[c]),
        .ret_save(ret_save[c]),
        .ret_restore(ret_restore[c]),
        .pwr_sw_on(pwr_sw_on[c]),
        .timeout_limit(timeout_limit_q),
        .wake_level(cfg.wake_level),
        .fault_clr(cfg.idle_fault_clr[c]),
        .ceiling(opstate.ceiling[c]),
        .clock_fault(opstate.core_fault[c]),
        .clock_fresh(opstate.clk_fresh[c]),
        .sequencer_ready(opstate.init_done),
        .critical(temp.critical),
        .window_close(est.window_close),
        .window_done(est.window_done),
        .ramp_req(ramp.req[c]),
        .ramp_level(ramp.to_level[c]),
        .ramp_grant(ramp.grant[c]),
        .state(idle.state[c]),
        .powered(idle.powered[c]),
        .waking(idle.waking[c]),
        .cap(cap.cap[c]),
        .fault(status.idle_fault[c])
    );
  end

  // Wakes are charged as a full step to one level
  assign ramp.from_level = ramp.to_level;
  assign ramp.full = '1;

endmodule
