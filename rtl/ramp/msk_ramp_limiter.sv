// Ramp limiter

module msk_ramp_limiter
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    msk_cfg_if.ramp cfg,
    msk_ramp_if.limiter seq_ramp,
    msk_ramp_if.limiter idle_ramp,
    msk_ramp_if.limiter droop_ramp,
    msk_rampstat_if.limiter stat
);

  localparam int unsigned RAIL_CORES = NUM_CORES / NUM_RAILS;
  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned NUM_REQ = NUM_GROUPS * RAIL_CORES;

  logic [RAMP_CONC_W-1:0] limit;

  // A limit of 0 counts as 1
  assign limit = (cfg.ramp_concurrent == '0) ? RAMP_CONC_W'(1) : cfg.ramp_concurrent;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic   [NUM_REQ-1:0] req;
    level_t [NUM_REQ-1:0] from_level;
    level_t [NUM_REQ-1:0] to_level;
    logic   [NUM_REQ-1:0] full;
    logic   [NUM_REQ-1:0] grant;

    // Gather the rail's requesters: sequencer, idle states, droop response
    for (genvar j = 0; j < RAIL_CORES; j++) begin : g_core
      localparam int unsigned CORE = r * RAIL_CORES + j;
      localparam int unsigned SEQ = j;
      localparam int unsigned IDLE = RAIL_CORES + j;
      localparam int unsigned DROOP = 2 * RAIL_CORES + j;

      assign req[SEQ] = seq_ramp.req[CORE];
      assign from_level[SEQ] = seq_ramp.from_level[CORE];
      assign to_level[SEQ] = seq_ramp.to_level[CORE];
      assign full[SEQ] = seq_ramp.full[CORE];
      assign seq_ramp.grant[CORE] = grant[SEQ];

      assign req[IDLE] = idle_ramp.req[CORE];
      assign from_level[IDLE] = idle_ramp.from_level[CORE];
      assign to_level[IDLE] = idle_ramp.to_level[CORE];
      assign full[IDLE] = idle_ramp.full[CORE];
      assign idle_ramp.grant[CORE] = grant[IDLE];

      assign req[DROOP] = droop_ramp.req[CORE];
      assign from_level[DROOP] = droop_ramp.from_level[CORE];
      assign to_level[DROOP] = droop_ramp.to_level[CORE];
      assign full[DROOP] = droop_ramp.full[CORE];
      assign droop_ramp.grant[CORE] = grant[DROOP];
    end

    msk_ramp_rail #(
        .RAIL_CORES(RAIL_CORES),
        .NUM_GROUPS(NUM_GROUPS)
    ) u_rail (
        .clk(clk),
        .rst_n(rst_n),
        .warm_rst(warm_rst),
        .req(req),
        .from_level(from_level),
        .to_level(to_level),
        .full(full),
        .grant(grant),
        .limit(limit),
        .size(cfg.ramp_bucket),
        .rate(cfg.ramp_refill),
        .hold_time(cfg.ramp_time),
        .age_limit(cfg.ramp_age),
        .ramp_step(cfg.ramp_step),
        .tokens(stat.tokens[r]),
        .active(stat.active[r]),
        .waiting(stat.waiting[r]),
        .longest_wait(stat.longest_wait[r])
    );
  end

  // A core holds while any of its requests waits
  assign stat.hold = (seq_ramp.req & ~seq_ramp.grant) | (idle_ramp.req & ~idle_ramp.grant) |
      (droop_ramp.req & ~droop_ramp.grant);

endmodule
