// Droop response

module msk_droop_response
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
    input logic [NUM_CORES*DROOP_W-1:0] droop_code,
    output logic [NUM_CORES-1:0] clk_stretch,
    output logic [NUM_CORES-1:0] issue_throttle,
    msk_cfg_if.droop cfg,
    msk_opstate_if.consumer opstate,
    msk_cap_if.source cap,
    msk_droop_if.droop droop,
    msk_ramp_if.requester ramp,
    msk_status_if.droop status
);

  localparam level_t CAP_OPEN = level_t'(TOP_LEVEL);

  level_t [NUM_CORES-1:0] core_cap;
  logic [NUM_CORES-1:0][ESCALATION_W-1:0] core_escalations;
  logic [NUM_CORES-1:0] core_droop_set;
  logic [NUM_CORES-1:0] core_req;
  logic [NUM_CORES-1:0] core_full;
  level_t [NUM_CORES-1:0] core_from;
  level_t [NUM_CORES-1:0] core_to;

  // One response per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    msk_droop_core u_core (
        .clk(clk),
        .rst_n(rst_n),
        .warm_rst(warm_rst),
        .droop_code(droop_code[c*DROOP_W+:DROOP_W]),
        .stretch_threshold(cfg.stretch_threshold),
        .stretch_release(cfg.stretch_release),
        .throttle_threshold(cfg.throttle_threshold),
        .throttle_release(cfg.throttle_release),
        .persist_cycles(cfg.droop_persist),
        .release_cycles(cfg.droop_release),
        .level(opstate.level[c]),
        .grant(ramp.grant[c]),
        .clk_stretch(clk_stretch[c]),
        .issue_throttle(issue_throttle[c]),
        .cap(core_cap[c]),
        .escalations(core_escalations[c]),
        .droop_set(core_droop_set[c]),
        .req(core_req[c]),
        .req_full(core_full[c]),
        .req_from(core_from[c]),
        .req_to(core_to[c])
    );
  end

  // Outputs
  assign cap.cap = core_cap;
  assign droop.stretch = clk_stretch;
  assign droop.throttle = issue_throttle;
  assign droop.hold = clk_stretch;
  assign droop.escalations = core_escalations;
  assign ramp.req = core_req;
  assign ramp.full = core_full;
  assign ramp.from_level = core_from;
  assign ramp.to_level = core_to;
  assign status.droop_set = core_droop_set;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      droop.active[c] = clk_stretch[c] | issue_throttle[c] | (core_cap[c] != CAP_OPEN);
    end
  end

endmodule
