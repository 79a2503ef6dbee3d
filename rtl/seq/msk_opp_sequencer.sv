// Operating-point sequencer

module msk_opp_sequencer
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,

    msk_cfg_if.seq cfg,
    msk_target_if.consumer target,
    msk_cap_if.consumer thermal_cap,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    input logic [NUM_CORES-1:0] droop_hold,
    msk_ramp_if.requester ramp,
    msk_opstate_if.sequencer opstate,
    msk_status_if.seq status,

    // Regulators
    output vcode_t [NUM_RAILS-1:0] vreg_code,
    output logic   [NUM_RAILS-1:0] vreg_req,
    input  logic   [NUM_RAILS-1:0] vreg_ack,

    // Clock generators
    output clk_code_t [NUM_CORES-1:0] clkgen_code,
    output logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack
);

  localparam int unsigned RAIL_CORES = NUM_CORES / NUM_RAILS;

  logic init_go;
  level_t [NUM_CORES-1:0] target_level;

  // Effective target pipeline
  level_t [NUM_CORES-1:0] floored;
  level_t [NUM_CORES-1:0] floored_q1;
  level_t [NUM_CORES-1:0] floored_q2;
  level_t [NUM_CORES-1:0] cap_soft;
  level_t [NUM_CORES-1:0] cap_hard;
  level_t [NUM_CORES-1:0] cap_all;
  level_t [NUM_CORES-1:0] committed;
  level_t [NUM_CORES-1:0] init_capped;
  level_t [NUM_CORES-1:0] cap_level;

  // Clock channel state
  logic [NUM_CORES-1:0] clk_issue;
  level_t [NUM_CORES-1:0] clk_issue_level;
  logic [NUM_CORES-1:0] clk_ready;
  level_t [NUM_CORES-1:0] last_req;
  level_t [NUM_CORES-1:0] ceiling;
  logic [NUM_CORES-1:0] clk_timeout_fault;
  logic [NUM_CORES-1:0] clk_stray_fault;
  logic [NUM_CORES-1:0] core_fault;

  logic [NUM_CORES-1:0] clk_fresh;

  // Regulator channel state
  logic [NUM_RAILS-1:0] vreg_issue;
  vcode_t [NUM_RAILS-1:0] vreg_issue_code;
  logic [NUM_RAILS-1:0] vreg_ready;
  logic [NUM_RAILS-1:0] vreg_idle;
  vcode_t [NUM_RAILS-1:0] vfloor;
  logic [NUM_RAILS-1:0] vreg_timeout_fault;
  logic [NUM_RAILS-1:0] vreg_stray_fault;
  logic [NUM_RAILS-1:0] rail_fault;
  logic [NUM_RAILS-1:0] rail_running;

  // Latch the first enable and the targets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_go <= 1'b0;
      target_level <= '0;
    end else begin
      if (cfg.loop_en) init_go <= 1'b1;

      if (target.valid) begin
        target_level <= target.level;
      end else if (cfg.loop_en && !init_go) begin
        for (int unsigned core = 0; core < NUM_CORES; core++) begin
          target_level[core] <= cfg.init_level;
        end
      end
    end
  end

  // Raise to the floor, then lower to every cap
  // The floor path has as many stages as the cap path, so a write of both limits lands at once.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_target
    assign floored[core] = (target_level[core] > cfg.sw_floor[core]) ? target_level[core]
        : cfg.sw_floor[core];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        floored_q1[core] <= '0;
        floored_q2[core] <= '0;
        cap_soft[core]  <= '0;
        cap_hard[core]  <= '0;
        cap_all[core]   <= '0;
        committed[core] <= '0;
        init_capped[core] <= '0;
        cap_level[core] <= '0;
      end else begin
        floored_q1[core] <= floored[core];
        floored_q2[core] <= floored_q1[core];
        cap_soft[core] <= (cfg.sw_ceiling[core] < thermal_cap.cap[core]) ? cfg.sw_ceiling[core]
            : thermal_cap.cap[core];
        cap_hard[core] <= (droop_cap.cap[core] < idle_cap.cap[core]) ? droop_cap.cap[core]
            : idle_cap.cap[core];
        cap_all[core] <= (cap_soft[core] < cap_hard[core]) ? cap_soft[core] : cap_hard[core];
        committed[core] <= (floored_q2[core] < cap_all[core]) ? floored_q2[core] : cap_all[core];
        init_capped[core] <= (cfg.init_level < cap_all[core]) ? cfg.init_level : cap_all[core];
        cap_level[core] <= cap_all[core];
      end
    end
  end

  // Mark clock channels that have not raised a request since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_fresh <= '1;
    end else begin
      clk_fresh <= clk_fresh & ~clkgen_req;
    end
  end

  // Clock channels
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clk
    msk_seq_clk_channel u_clk_channel (
        .clk(clk),
        .rst_n(rst_n),
        .issue(clk_issue[core]),
        .issue_level(clk_issue_level[core]),
        .issue_code(cfg.op_clk_code[clk_issue_level[core]]),
        .timeout(cfg.clk_timeout),
        .fault_clr(cfg.clk_fault_clr[core]),
        .req(clkgen_req[core]),
        .code(clkgen_code[core]),
        .ack(clkgen_ack[core]),
        .ready(clk_ready[core]),
        .level(opstate.level[core]),
        .last_req(last_req[core]),
        .ceiling(ceiling[core]),
        .timeout_fault(clk_timeout_fault[core]),
        .stray_fault(clk_stray_fault[core])
    );
  end

  assign core_fault = clk_timeout_fault | clk_stray_fault;

  // Regulator channels and rail engines
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    localparam int unsigned BASE = rail * RAIL_CORES;

    msk_seq_vreg_channel u_vreg_channel (
        .clk(clk),
        .rst_n(rst_n),
        .issue(vreg_issue[rail]),
        .issue_code(vreg_issue_code[rail]),
        .slew_step(cfg.slew_step),
        .settle(cfg.settle),
        .timeout(cfg.vreg_timeout),
        .fault_clr(cfg.vreg_fault_clr[rail]),
        .req(vreg_req[rail]),
        .setpoint(vreg_code[rail]),
        .ack(vreg_ack[rail]),
        .ready(vreg_ready[rail]),
        .idle(vreg_idle[rail]),
        .vfloor(vfloor[rail]),
        .vforce(opstate.vforce[rail]),
        .timeout_fault(vreg_timeout_fault[rail]),
        .stray_fault(vreg_stray_fault[rail])
    );

    msk_seq_rail #(
        .RAIL_CORES(RAIL_CORES)
    ) u_rail (
        .clk(clk),
        .rst_n(rst_n),
        .init_go(init_go),
        .init_capped(init_capped[BASE+:RAIL_CORES]),
        .cap_level(cap_level[BASE+:RAIL_CORES]),
        .op_vmin(cfg.op_vmin),
        .committed(committed[BASE+:RAIL_CORES]),
        .droop_cap(droop_cap.cap[BASE+:RAIL_CORES]),
        .thermal_cap(thermal_cap.cap[BASE+:RAIL_CORES]),
        .droop_hold(droop_hold[BASE+:RAIL_CORES]),
        .ramp_req(ramp.req[BASE+:RAIL_CORES]),
        .ramp_from(ramp.from_level[BASE+:RAIL_CORES]),
        .ramp_to(ramp.to_level[BASE+:RAIL_CORES]),
        .ramp_grant(ramp.grant[BASE+:RAIL_CORES]),
        .clk_issue(clk_issue[BASE+:RAIL_CORES]),
        .clk_issue_level(clk_issue_level[BASE+:RAIL_CORES]),
        .clk_ready(clk_ready[BASE+:RAIL_CORES]),
        .clk_req(clkgen_req[BASE+:RAIL_CORES]),
        .last_req(last_req[BASE+:RAIL_CORES]),
        .ceiling(ceiling[BASE+:RAIL_CORES]),
        .core_fault(core_fault[BASE+:RAIL_CORES]),
        .vreg_issue(vreg_issue[rail]),
        .vreg_issue_code(vreg_issue_code[rail]),
        .vreg_ready(vreg_ready[rail]),
        .vreg_idle(vreg_idle[rail]),
        .setpoint(vreg_code[rail]),
        .vfloor(vfloor[rail]),
        .rail_fault(rail_fault[rail]),
        .running(rail_running[rail])
    );
  end

  assign rail_fault = vreg_timeout_fault | vreg_stray_fault;

  // Published state
  assign opstate.ceiling = ceiling;
  assign opstate.committed = committed;
  assign opstate.core_fault = core_fault;
  assign opstate.clk_fresh = clk_fresh;
  assign opstate.setpoint = vreg_code;
  assign opstate.vfloor = vfloor;
  assign opstate.rail_fault = rail_fault;
  assign opstate.init_done = &rail_running;

  assign status.vreg_timeout = vreg_timeout_fault;
  assign status.vreg_stray = vreg_stray_fault;
  assign status.clk_timeout = clk_timeout_fault;
  assign status.clk_stray = clk_stray_fault;
  assign ramp.full = '0;

endmodule
