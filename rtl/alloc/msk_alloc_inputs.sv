// Allocator input tables and latches

module msk_alloc_inputs
  import msk_pkg::*;
  import msk_alloc_pkg::*;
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
    input logic prep_first,
    input logic [GROUP_W-1:0] prep_group,
    input logic alloc_first,
    input logic pred_first,
    input logic demand_first,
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
    output logic [NUM_CORES-1:0] wake_l,
    output logic tables_ready,
    output power_t window_power[NUM_CORES],
    output power_t previous_power[NUM_CORES],
    output budget_t grant_l,
    output budget_t rail_budget_l[NUM_RAILS],
    output power_t thermal_l[NUM_CORES],
    output temp_t temp_l[NUM_CORES],
    output level_t ceil_l[NUM_CORES],
    output level_t floor_l[NUM_CORES],
    output policy_e policy_l,
    output logic [POL_COUNT_W-1:0] count_l,
    output level_t kfloor[NUM_RAILS],
    output level_t kown[NUM_RAILS],
    output logic [NUM_CORES-1:0] active,
    output class_t class_l[NUM_CORES],
    output logic [NUM_CORES-1:0] can_raise,
    output logic [NUM_CORES-1:0] can_cut,
    output level_t demand_hold[NUM_CORES],
    output level_t demand_hold_volt[NUM_CORES],
    output level_t demand_up[NUM_CORES],
    output level_t demand_up_volt[NUM_CORES],
    output level_t demand_down[NUM_CORES],
    output level_t demand_down_volt[NUM_CORES],
    output level_t lvl_window[NUM_CORES],
    output freq_t freq_window[NUM_CORES],
    output level_t lvl_commit[NUM_CORES],
    output level_t kwindow[NUM_RAILS],
    output level_t kcommit[NUM_RAILS],
    output scale_t scale_window[NUM_RAILS],
    output logic [VOFF_W-1:0] voffset_window[NUM_RAILS]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);

  vrail_t vrail_l[NUM_LEVELS];

  // Take the commit's configuration in its window_done cycle
  // The commit work can wait behind an allocation past a table swap or a
  // register write, so it works only from these copies.
  freq_t [NUM_LEVELS-1:0] commit_freq;
  leak_t [LEAK_ENTRIES-1:0] commit_leak;
  vcode_t [NUM_LEVELS-1:0] commit_vmin;
  activity_t commit_wake;
  activity_t commit_min;

  always_ff @(posedge clk) begin
    if (est.window_done) begin
      commit_freq <= cfg.level_freq;
      commit_leak <= cfg.leak_grid;
      commit_vmin <= cfg.op_vmin;
      commit_wake <= cfg.wake_activity;
      commit_min  <= cfg.min_activity;
    end
  end

  // Take each core's activity per clock and its wake flag
  // Two stages are kept so that the commit work keeps its schedule.
  logic [1:0] prep_valid;
  logic [GROUP_W-1:0] prep_tag[2];
  activity_t prep_unit[PER_RAIL];
  activity_t prep_unit2[PER_RAIL];
  logic [PER_RAIL-1:0] prep_wake, prep_wake2;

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
      prep_unit[j]  <= est.act_unit[c];
      prep_wake[j]  <= est.gated[c] || (est.activity[c] < commit_min);
      prep_unit2[j] <= prep_unit[j];
    end
    prep_wake2 <= prep_wake;
  end

  // Substitute the wake activity for gated and idle cores
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) act_unit[c] <= '0;
      wake_l <= '0;
    end else if (prep_valid[1]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(prep_tag[1]) * PER_RAIL + j);
        wake_l[c]   <= prep_wake2[j];
        act_unit[c] <= prep_wake2[j] ? commit_wake : prep_unit2[j];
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
      freq_l <= commit_freq;
      leak_l <= commit_leak;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        automatic vrail_t clipped;
        vrail_l[k]  <= VRAIL_W'(commit_vmin[k] * VRAIL_PER_VCODE);
        vscale_l[k] <= SCALE_W'((2 * VRAIL_W)'(vrail_l[k] * vrail_l[k]) >> VRAIL_W);
        if (vrail_l[k] < VRAIL_W'(LEAK_VBASE)) clipped = VRAIL_W'(LEAK_VBASE);
        else if (vrail_l[k] > VRAIL_W'(LEAK_VTOP)) clipped = VRAIL_W'(LEAK_VTOP);
        else clipped = vrail_l[k];
        voffset_l[k] <= VOFF_W'(clipped - VRAIL_W'(LEAK_VBASE));
      end
    end
  end

  // Keep the latest and the previous window power
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tables_ready <= 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        window_power[c]   <= '0;
        previous_power[c] <= '0;
      end
    end else if (prep_first) begin
      tables_ready <= 1'b1;
      for (int c = 0; c < NUM_CORES; c++) begin
        window_power[c]   <= est.power[c];
        previous_power[c] <= window_power[c];
      end
    end
  end

  // Latch the capping result with the caps, floors, temperatures and policy
  // Every result is latched, also during an allocation, because the
  // sequencer then abandons that allocation and starts again on this one.
  level_t present_l[NUM_CORES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_l  <= '0;
      policy_l <= POLICY_EQUAL;
      count_l  <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_budget_l[r] <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        thermal_l[c] <= '0;
        temp_l[c] <= '0;
        ceil_l[c] <= '0;
        floor_l[c] <= '0;
        present_l[c] <= '0;
      end
    end else if (budget.valid) begin
      grant_l  <= budget.pkg_grant;
      policy_l <= cfg.policy;
      count_l  <= (int'(cfg.pol_count) > NUM_CORES) ? POL_COUNT_W'(NUM_CORES) : cfg.pol_count;
      for (int r = 0; r < NUM_RAILS; r++) rail_budget_l[r] <= budget.rail_budget[r];
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic
        reach_t
        ceil_reach = reach_of(
            cfg.sw_ceiling[c]
        ) & reach_of(
            thermal_cap.cap[c]
        ) & reach_of(
            droop_cap.cap[c]
        ) & reach_of(
            idle_cap.cap[c]
        );
        automatic level_t capped = top_of(ceil_reach);
        automatic level_t lowest = top_of(ceil_reach & reach_of(cfg.sw_floor[c]));
        thermal_l[c] <= budget.thermal_budget[c];
        temp_l[c] <= temp.temp[c];
        present_l[c] <= (opstate.core_fault[c] || opstate.rail_fault[c/PER_RAIL]) ?
            opstate.ceiling[c] : opstate.committed[c];
        // Pin a faulted core at its tracked level, where the device may really be
        if (opstate.core_fault[c] || opstate.rail_fault[c/PER_RAIL]) begin
          ceil_l[c] <= opstate.ceiling[c];
          floor_l[c] <= opstate.ceiling[c];
        end else begin
          ceil_l[c] <= capped;
          floor_l[c] <= lowest;
        end
      end
    end
  end

  // Rail voltage floors and active cores, taken as an allocation starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        kfloor[r] <= '0;
        kown[r] <= '0;
      end
      active <= '0;
    end else if (alloc_first) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic reach_t reach = '0;
        automatic reach_t reach_present = '0;
        automatic reach_t reach_top = '0;
        for (int j = 0; j < PER_RAIL; j++) begin
          reach = reach | reach_of(floor_l[r*PER_RAIL+j]);
          reach_present = reach_present | reach_of(present_l[r*PER_RAIL+j]);
          reach_top = reach_top | reach_of(ceil_l[r*PER_RAIL+j]);
        end
        kfloor[r] <= top_of(reach);
        kown[r] <= top_of(reach | (reach_present & reach_top));
      end
      for (int c = 0; c < NUM_CORES; c++) active[c] <= ceil_l[c] > floor_l[c];
    end
  end

  // Committed levels, a faulted core at its ceiling, and their rail maxima
  level_t commit_now[NUM_CORES];
  level_t kcommit_now[NUM_RAILS];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      commit_now[c] = (opstate.core_fault[c] || opstate.rail_fault[c/PER_RAIL]) ?
          opstate.ceiling[c] : opstate.committed[c];
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic reach_t reach = '0;
      for (int j = 0; j < PER_RAIL; j++) reach = reach | reach_of(commit_now[r*PER_RAIL+j]);
      kcommit_now[r] = top_of(reach);
    end
  end

  // Take one set of committed levels as the predictor starts
  // The first rail is issued in the same cycle and prices the set directly.
  // Its rail maximum is a thermometer OR in front of the pricer's table
  // reads, no deeper than the candidate add of the search passes.
  level_t pred_commit[NUM_CORES];
  level_t pred_kcommit[NUM_RAILS];

  always_ff @(posedge clk) begin
    if (pred_first) begin
      pred_commit  <= commit_now;
      pred_kcommit <= kcommit_now;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) lvl_commit[c] = pred_first ? commit_now[c] : pred_commit[c];
    for (int r = 0; r < NUM_RAILS; r++) kcommit[r] = pred_first ? kcommit_now[r] : pred_kcommit[r];
  end

  // Take the classes and committed levels as the demand pass starts
  level_t demand_commit[NUM_CORES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        class_l[c] <= '0;
        demand_commit[c] <= '0;
      end
    end else if (demand_first) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        class_l[c] <= cfg.pol_class[c];
        demand_commit[c] <= commit_now[c];
      end
    end
  end

  // Present level within the limits, one level up and down, and their rail voltages
  level_t demand_raised[NUM_CORES];
  level_t demand_rail  [NUM_RAILS];
  level_t demand_keep  [NUM_RAILS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic reach_t reach = '0;
      for (int j = 0; j < PER_RAIL; j++) reach = reach | reach_of(demand_commit[r*PER_RAIL+j]);
      demand_rail[r] <= top_of(reach);
      demand_keep[r] <= (demand_rail[r] > kfloor[r]) ? demand_rail[r] : kfloor[r];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic level_t kp = demand_keep[c/PER_RAIL];
      demand_raised[c] <= (demand_commit[c] > floor_l[c]) ? demand_commit[c] : floor_l[c];
      demand_hold[c] <= (demand_raised[c] < ceil_l[c]) ? demand_raised[c] : ceil_l[c];
      demand_hold_volt[c] <= (demand_hold[c] > kp) ? demand_hold[c] : kp;
      demand_up[c] <= (demand_hold[c] < ceil_l[c]) ? demand_hold[c] + 1'b1 : ceil_l[c];
      demand_up_volt[c] <= (demand_up[c] > kp) ? demand_up[c] : kp;
      demand_down[c] <= (demand_hold[c] > floor_l[c]) ? demand_hold[c] - 1'b1 : floor_l[c];
      demand_down_volt[c] <= (demand_down[c] > kp) ? demand_down[c] : kp;
      can_raise[c] <= active[c] && (demand_hold[c] < ceil_l[c]);
      can_cut[c] <= active[c] && (demand_hold[c] > floor_l[c]);
    end
  end

  // Follow the window's levels for the predictor
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      lvl_window[c] <= est.level[c];
      freq_window[c] <= est.favg[c];
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic reach_t reach_window = '0;
      for (int j = 0; j < PER_RAIL; j++) reach_window = reach_window | reach_of(lvl_window[r*PER_RAIL+j]);
      kwindow[r] <= top_of(reach_window);
    end
  end

  // Follow the voltage that each rail had over the window
  // The window term is priced at the window's own scale and average voltage,
  // because the rail slews after a core is lowered and before it is raised,
  // and the table voltage of the closing levels then misses what was drawn.
  vrail_t vavg_window[NUM_RAILS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic vrail_t clipped;
      vavg_window[r]  <= est.rail_vavg[r];
      scale_window[r] <= est.rail_scale[r];
      if (vavg_window[r] < VRAIL_W'(LEAK_VBASE)) clipped = VRAIL_W'(LEAK_VBASE);
      else if (vavg_window[r] > VRAIL_W'(LEAK_VTOP)) clipped = VRAIL_W'(LEAK_VTOP);
      else clipped = vavg_window[r];
      voffset_window[r] <= VOFF_W'(clipped - VRAIL_W'(LEAK_VBASE));
    end
  end

endmodule
