// Allocator input tables and latches

module msk_alloc_inputs
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned GROUP_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1,
    localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3
) (
    input logic clk,
    input logic rst_n,
    input logic prep_issue,
    input logic prep_load,
    input logic [GROUP_W-1:0] prep_group,
    msk_cfg_if.alloc cfg,
    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.allocator budget,
    msk_opstate_if.consumer opstate,
    msk_cap_if.consumer thermal_cap,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    output activity_t act_unit[NUM_CORES],
    output freq_t [NUM_LEVELS-1:0] freq_l,
    output leak_t [LEAK_ENTRIES-1:0] leak_l,
    output scale_t [NUM_LEVELS-1:0] vscale_l,
    output logic [VOFF_W-1:0] voffset_l[NUM_LEVELS],
    output budget_t grant_l,
    output budget_t rail_budget_l[NUM_RAILS],
    output power_t thermal_l[NUM_CORES],
    output temp_t temp_l[NUM_CORES],
    output level_t ceil_l[NUM_CORES],
    output level_t floor_l[NUM_CORES],
    output level_t fault_l[NUM_CORES],
    output level_t lvl_window[NUM_CORES],
    output level_t lvl_commit[NUM_CORES],
    output level_t kwindow[NUM_RAILS],
    output level_t kcommit[NUM_RAILS]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);

  vrail_t vrail_l[NUM_LEVELS];

  // Scale each core's activity to unit frequency
  logic [1:0] prep_valid;
  logic [GROUP_W-1:0] prep_tag[2];
  activity_t prep_activity[PER_RAIL];
  freq_t prep_inv[PER_RAIL];
  logic [PER_RAIL-1:0] prep_wake, prep_wake2;
  logic [ACTIVITY_W/2+FREQ_W-1:0] prep_hi[PER_RAIL];
  logic [ACTIVITY_W/2+FREQ_W-1:0] prep_lo[PER_RAIL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid <= '0;
    end else begin
      prep_valid <= {prep_valid[0], prep_issue};
    end
  end

  always_ff @(posedge clk) begin
    prep_tag[0] <= prep_group;
    prep_tag[1] <= prep_tag[0];
    for (int j = 0; j < PER_RAIL; j++) begin
      automatic logic [CORE_W-1:0] c = CORE_W'(int'(prep_group) * PER_RAIL + j);
      prep_activity[j] <= est.activity[c];
      prep_inv[j] <= cfg.level_freq_inv[est.level[c]];
      prep_wake[j] <= est.gated[c] || (est.activity[c] < cfg.min_activity);
      prep_hi[j] <= prep_activity[j][ACTIVITY_W-1:ACTIVITY_W/2] * prep_inv[j];
      prep_lo[j] <= prep_activity[j][ACTIVITY_W/2-1:0] * prep_inv[j];
    end
    prep_wake2 <= prep_wake;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) act_unit[c] <= '0;
    end else if (prep_valid[1]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(prep_tag[1]) * PER_RAIL + j);
        automatic logic [ACTIVITY_W+FREQ_W-1:0] full;
        full = ({prep_hi[j], {(ACTIVITY_W / 2) {1'b0}}} + (ACTIVITY_W + FREQ_W)'(prep_lo[j]))
            >> FREQ_INV_FRAC;
        if (prep_wake2[j]) begin
          act_unit[c] <= cfg.wake_activity;
        end else if (full > (ACTIVITY_W + FREQ_W)'({ACTIVITY_W{1'b1}})) begin
          act_unit[c] <= {ACTIVITY_W{1'b1}};
        end else begin
          act_unit[c] <= full[ACTIVITY_W-1:0];
        end
      end
    end
  end

  // Latch the tables and convert each level's voltage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq_l   <= '0;
      leak_l   <= '0;
      vscale_l <= '0;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        vrail_l[k]   <= '0;
        voffset_l[k] <= '0;
      end
    end else if (prep_load) begin
      freq_l <= cfg.level_freq;
      leak_l <= cfg.leak_grid;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        automatic vrail_t clipped;
        vrail_l[k]  <= VRAIL_W'(cfg.op_vmin[k] * VRAIL_PER_VCODE);
        vscale_l[k] <= SCALE_W'((2 * VRAIL_W)'(vrail_l[k] * vrail_l[k]) >> VRAIL_W);
        if (vrail_l[k] < VRAIL_W'(LEAK_VBASE)) clipped = VRAIL_W'(LEAK_VBASE);
        else if (vrail_l[k] > VRAIL_W'(LEAK_VTOP)) clipped = VRAIL_W'(LEAK_VTOP);
        else clipped = vrail_l[k];
        voffset_l[k] <= VOFF_W'(clipped - VRAIL_W'(LEAK_VBASE));
      end
    end
  end

  // Latch the capping result with the caps, floors and temperatures

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_l <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_budget_l[r] <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        thermal_l[c] <= '0;
        temp_l[c] <= '0;
        ceil_l[c] <= '0;
        floor_l[c] <= '0;
        fault_l[c] <= '0;
      end
    end else if (budget.valid) begin
      grant_l <= budget.pkg_grant;
      for (int r = 0; r < NUM_RAILS; r++) rail_budget_l[r] <= budget.rail_budget[r];
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic level_t ce = cfg.sw_ceiling[c];
        if (thermal_cap.cap[c] < ce) ce = thermal_cap.cap[c];
        if (droop_cap.cap[c] < ce) ce = droop_cap.cap[c];
        if (idle_cap.cap[c] < ce) ce = idle_cap.cap[c];
        thermal_l[c] <= budget.thermal_budget[c];
        temp_l[c] <= temp.temp[c];
        ceil_l[c] <= ce;
        floor_l[c] <= (cfg.sw_floor[c] < ce) ? cfg.sw_floor[c] : ce;
        fault_l[c] <= (opstate.core_fault[c] || opstate.rail_fault[c/PER_RAIL]) ?
            opstate.ceiling[c] : '0;
      end
    end
  end

  // Follow the window and committed levels for the predictor
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      lvl_window[c] <= est.level[c];
      lvl_commit[c] <= (opstate.core_fault[c] || opstate.rail_fault[c/PER_RAIL]) ?
          opstate.ceiling[c] : opstate.committed[c];
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic level_t kw = '0;
      automatic level_t kc = '0;
      for (int j = 0; j < PER_RAIL; j++) begin
        if (lvl_window[r*PER_RAIL+j] > kw) kw = lvl_window[r*PER_RAIL+j];
        if (lvl_commit[r*PER_RAIL+j] > kc) kc = lvl_commit[r*PER_RAIL+j];
      end
      kwindow[r] <= kw;
      kcommit[r] <= kc;
    end
  end

endmodule
