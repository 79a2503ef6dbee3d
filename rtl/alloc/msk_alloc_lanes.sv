// Allocator price lanes

module msk_alloc_lanes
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
    input logic pass_issue,
    input pass_e pass_kind,
    input logic [GROUP_W-1:0] pass_group,
    input pass_e pass_kind_next,
    input logic [GROUP_W-1:0] pass_group_next,
    input logic search_start,
    input logic volt_plan,
    input logic level_clip,
    input logic [POWER_W+$clog2(NUM_CORES/NUM_RAILS)-1:0] budget_sum[NUM_RAILS],
    input logic [POWER_W+$clog2(NUM_CORES)-1:0] budget_total,
    input budget_t grant_l,
    input budget_t rail_budget_l[NUM_RAILS],

    input activity_t act_unit[NUM_CORES],
    input temp_t temp_l[NUM_CORES],
    input freq_t [NUM_LEVELS-1:0] freq_l,
    input leak_t [LEAK_ENTRIES-1:0] leak_l,
    input scale_t [NUM_LEVELS-1:0] vscale_l,
    input logic [VOFF_W-1:0] voffset_l[NUM_LEVELS],
    input logic [NUM_CORES-1:0] wake_l,
    input level_t floor_l[NUM_CORES],
    input level_t ceil_l[NUM_CORES],
    input level_t kfloor[NUM_RAILS],
    input level_t kown[NUM_RAILS],
    input logic present_shares,
    input level_t demand_ceil[NUM_CORES],
    input level_t demand_ceil_volt[NUM_CORES],
    input level_t demand_hold[NUM_CORES],
    input level_t demand_hold_volt[NUM_CORES],
    input level_t demand_up[NUM_CORES],
    input level_t demand_up_volt[NUM_CORES],
    input level_t demand_down[NUM_CORES],
    input level_t demand_down_volt[NUM_CORES],
    input level_t lvl_window[NUM_CORES],
    input freq_t freq_window[NUM_CORES],
    input level_t lvl_commit[NUM_CORES],
    input level_t kwindow[NUM_RAILS],
    input level_t kcommit[NUM_RAILS],
    input scale_t scale_window[NUM_RAILS],
    input logic [VOFF_W-1:0] voffset_window[NUM_RAILS],
    input power_t core_budget[NUM_CORES],
    input power_t thermal_l[NUM_CORES],
    input logic [NUM_CORES-1:0] hot,

    output level_t lo[NUM_CORES],
    output level_t krail[NUM_RAILS],
    output power_t floor_price[NUM_CORES],
    output power_t price[NUM_CORES],
    output power_t price_up[NUM_CORES],
    output power_t price_volt[NUM_CORES],
    output power_t price_low[NUM_CORES],
    output power_t price_low_volt[NUM_CORES],
    output power_t pred_window[NUM_CORES],
    output power_t pred_commit[NUM_CORES],
    output power_t demand_price[NUM_CORES],
    output power_t demand_floor[NUM_CORES],
    output power_t hold_price[NUM_CORES],
    output power_t raise_price[NUM_CORES],
    output power_t cut_price[NUM_CORES]
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned PRICERS = 3;
  localparam int unsigned TAG_W = 4 + GROUP_W;

  // Candidate level of a search step, clipped to the table
  function automatic logic [LEVEL_W:0] candidate(level_t base, pass_e kind, int unsigned idx);
    automatic int unsigned stride;
    stride = (kind inside {PASS_OWN_COARSE, PASS_RAIL_COARSE, PASS_RAIL_COARSE_LOW}) ? 4 : 1;
    return (LEVEL_W + 1)'(base) + (LEVEL_W + 1)'(stride * (idx + 1));
  endfunction

  function automatic level_t clip_level(logic [LEVEL_W:0] value);
    return value[LEVEL_W] ? level_t'(TOP_LEVEL) : value[LEVEL_W-1:0];
  endfunction

  function automatic level_t max_level(level_t x, level_t y);
    return (x > y) ? x : y;
  endfunction

  function automatic level_t min_level(level_t x, level_t y);
    return (x < y) ? x : y;
  endfunction

  logic price_valid[PER_RAIL][PRICERS];
  logic [TAG_W-1:0] price_tag[PER_RAIL][PRICERS];
  power_t price_out[PER_RAIL][PRICERS];

  for (genvar j = 0; j < PER_RAIL; j++) begin : g_lane
    // Keep a copy of the pass kind and rail in every lane, taken a cycle ahead,
    // so that each lane's operand selects start from its own registers. They
    // are kept apart because synthesis joins equal registers.
    (* keep *) pass_e lane_kind;
    (* keep *) logic [GROUP_W-1:0] lane_group;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_kind  <= PASS_FLOOR;
        lane_group <= '0;
      end else begin
        lane_kind  <= pass_kind_next;
        lane_group <= pass_group_next;
      end
    end

    for (genvar k = 0; k < PRICERS; k++) begin : g_pricer
      level_t in_level;
      level_t in_vlevel;
      freq_t in_freq;
      logic in_use_freq;
      logic [CORE_W-1:0] core;
      logic [GROUP_W-1:0] rail;

      always_comb begin
        core = CORE_W'(int'(lane_group) * PER_RAIL + j);
        rail = lane_group;
        in_level = '0;
        in_vlevel = '0;
        in_freq = '0;
        in_use_freq = 1'b0;
        unique case (lane_kind)
          PASS_FLOOR: begin
            in_level  = floor_l[core];
            in_vlevel = kfloor[rail];
          end
          PASS_OWN_COARSE, PASS_OWN_FINE: begin
            in_level  = clip_level(candidate(lo[core], lane_kind, k));
            in_vlevel = max_level(in_level, present_shares ? kown[rail] : kfloor[rail]);
          end
          // Price every core of the rail at a candidate rail voltage
          PASS_RAIL_COARSE, PASS_RAIL_FINE: begin
            in_vlevel = clip_level(candidate(krail[rail], lane_kind, k));
            in_level  = min_level(lo[core], in_vlevel);
          end
          // Price the same cores one level down, where their floor allows
          PASS_RAIL_COARSE_LOW, PASS_RAIL_FINE_LOW: begin
            in_vlevel = clip_level(candidate(krail[rail], lane_kind, k));
            in_level  = min_level(lo[core], in_vlevel);
            if (in_level > floor_l[core]) in_level = in_level - 1'b1;
          end
          // Price the level, the level above and the next rail voltage
          PASS_FINAL: begin
            in_level  = (k == 1) ? clip_level((LEVEL_W + 1)'(lo[core]) + 1'b1) : lo[core];
            in_vlevel = krail[rail];
            if (k == 1) in_vlevel = max_level(in_level, krail[rail]);
            if (k == 2) in_vlevel = clip_level((LEVEL_W + 1)'(krail[rail]) + 1'b1);
          end
          // Price the level below at the rail voltage and the next one
          PASS_TRIM: begin
            in_level  = (lo[core] == '0) ? '0 : lo[core] - 1'b1;
            in_vlevel = krail[rail];
            if (k != 0) in_vlevel = clip_level((LEVEL_W + 1)'(krail[rail]) + 1'b1);
          end
          // Price the ceiling, the floor and the present level
          PASS_DEMAND_FIRST: begin
            in_level = (k == 0) ? demand_ceil[core] : (k == 1) ? floor_l[core] : demand_hold[core];
            in_vlevel = (k == 0) ? demand_ceil_volt[core] : (k == 1) ? kfloor[rail] :
                demand_hold_volt[core];
          end
          // Price one level up and one level down
          PASS_DEMAND_SECOND: begin
            in_level  = (k == 0) ? demand_up[core] : demand_down[core];
            in_vlevel = (k == 0) ? demand_up_volt[core] : demand_down_volt[core];
          end
          // Price the window at its average frequency and the committed level
          PASS_PRED: begin
            in_level = (k == 0) ? lvl_window[core] : lvl_commit[core];
            in_vlevel = (k == 0) ? kwindow[rail] : kcommit[rail];
            in_freq = freq_window[core];
            in_use_freq = (k == 0);
          end
          default: ;
        endcase
      end

      msk_alloc_pricer #(
          .TAG_W(TAG_W)
      ) u_pricer (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(pass_issue),
          .in_tag({pass_kind, pass_group}),
          .in_activity(act_unit[core]),
          .in_temp(temp_l[core]),
          .in_level(in_level),
          .in_vlevel(in_vlevel),
          .in_freq(in_freq),
          .in_use_freq(in_use_freq),
          .in_scale(scale_window[rail]),
          .in_voffset(voffset_window[rail]),
          .level_freq(freq_l),
          .vscale(vscale_l),
          .voffset(voffset_l),
          .leak_grid(leak_l),
          .out_valid(price_valid[j][k]),
          .out_tag(price_tag[j][k]),
          .out_price(price_out[j][k])
      );
    end
  end

  // Write the prices back
  pass_e back_kind;
  logic [GROUP_W-1:0] back_group;
  assign back_kind  = pass_e'(price_tag[0][0][TAG_W-1:GROUP_W]);
  assign back_group = price_tag[0][0][GROUP_W-1:0];

  always_ff @(posedge clk) begin
    if (price_valid[0][0]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        unique case (back_kind)
          PASS_FLOOR: floor_price[c] <= price_out[j][0];
          PASS_FINAL: begin
            price[c] <= price_out[j][0];
            price_up[c] <= price_out[j][1];
            price_volt[c] <= price_out[j][2];
          end
          PASS_TRIM: begin
            price_low[c] <= price_out[j][0];
            price_low_volt[c] <= price_out[j][1];
          end
          PASS_PRED: begin
            pred_window[c] <= price_out[j][0];
            pred_commit[c] <= price_out[j][1];
          end
          PASS_DEMAND_FIRST: begin
            demand_price[c] <= price_out[j][0];
            demand_floor[c] <= price_out[j][1];
            hold_price[c]   <= price_out[j][2];
          end
          PASS_DEMAND_SECOND: begin
            raise_price[c] <= price_out[j][0];
            cut_price[c]   <= price_out[j][1];
          end
          default: ;
        endcase
      end
    end
  end

  // Levels of the rail voltage search's last candidate taken
  level_t rail_pick[NUM_CORES];

  // Step each core's own-voltage search, and clip the levels to the rail
  // voltage once the rail search ends
  always_ff @(posedge clk) begin
    if (search_start) begin
      for (int c = 0; c < NUM_CORES; c++) lo[c] <= floor_l[c];
    end else if (level_clip) begin
      for (int c = 0; c < NUM_CORES; c++) lo[c] <= rail_pick[c];
    end else if (price_valid[0][0]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        automatic level_t next = lo[c];
        for (int k = 0; k < PRICERS; k++) begin
          automatic logic [LEVEL_W:0] cand = candidate(lo[c], back_kind, k);
          if (cand <= (LEVEL_W + 1)'(ceil_l[c]) && price_out[j][k] <= core_budget[c]) begin
            next = cand[LEVEL_W-1:0];
          end
        end
        if (back_kind inside {PASS_OWN_COARSE, PASS_OWN_FINE}) lo[c] <= next;
      end
    end
  end

  // Keep each core's price at a candidate rail voltage, and whether it fits
  // the core's budget, until its price one level down comes in
  power_t up_price[PRICERS][PER_RAIL];
  logic up_keep[PRICERS][PER_RAIL];
  logic up_cool[PRICERS][PER_RAIL];
  level_t up_level[PRICERS][PER_RAIL];
  level_t low_level[PRICERS][PER_RAIL];

  always_ff @(posedge clk) begin
    if (price_valid[0][0] && (back_kind inside {PASS_RAIL_COARSE, PASS_RAIL_FINE})) begin
      for (int k = 0; k < PRICERS; k++) begin
        for (int j = 0; j < PER_RAIL; j++) begin
          automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
          automatic level_t volt = clip_level(candidate(krail[back_group], back_kind, k));
          automatic level_t level = min_level(lo[c], volt);
          up_price[k][j] <= price_out[j][k];
          up_keep[k][j] <= (price_out[j][k] <= core_budget[c]) || (level <= floor_l[c]);
          up_cool[k][j] <= (price_out[j][k] <= thermal_l[c]) || hot[c];
          up_level[k][j] <= level;
          low_level[k][j] <= (level > floor_l[c]) ? level - 1'b1 : level;
        end
      end
    end
  end

  // Pick each core's price at the candidate or one level down
  power_t pick_price[PRICERS][PER_RAIL];
  logic pick_cool[PRICERS][PER_RAIL];
  level_t pick_level[PRICERS][PER_RAIL];
  logic pick_valid;
  pass_e pick_kind;
  logic [GROUP_W-1:0] pick_group;

  always_ff @(posedge clk) begin
    if (!rst_n) pick_valid <= 1'b0;
    else pick_valid <= price_valid[0][0] && (back_kind inside {PASS_RAIL_COARSE_LOW, PASS_RAIL_FINE_LOW});
    pick_kind  <= (back_kind == PASS_RAIL_COARSE_LOW) ? PASS_RAIL_COARSE : PASS_RAIL_FINE;
    pick_group <= back_group;
    for (int k = 0; k < PRICERS; k++) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        pick_price[k][j] <= up_keep[k][j] ? up_price[k][j] : price_out[j][k];
        pick_cool[k][j] <= up_keep[k][j] ? up_cool[k][j] : (price_out[j][k] <= thermal_l[c]) || hot[c];
        pick_level[k][j] <= up_keep[k][j] ? up_level[k][j] : low_level[k][j];
      end
    end
  end

  // Sum each candidate's picked prices over the rail, and carry the levels
  logic [RAIL_SUM_W-1:0] fit_sum[LOCAL_W+1][PRICERS][PER_RAIL];
  logic fit_cool[LOCAL_W+1][PRICERS][PER_RAIL];
  level_t fit_level[LOCAL_W+1][PRICERS][PER_RAIL];
  logic fit_valid[LOCAL_W+1];
  pass_e fit_kind[LOCAL_W+1];
  logic [GROUP_W-1:0] fit_group[LOCAL_W+1];

  always_comb begin
    fit_valid[0] = pick_valid;
    fit_kind[0]  = pick_kind;
    fit_group[0] = pick_group;
    for (int k = 0; k < PRICERS; k++) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        fit_sum[0][k][j]   = RAIL_SUM_W'(pick_price[k][j]);
        fit_cool[0][k][j]  = pick_cool[k][j];
        fit_level[0][k][j] = pick_level[k][j];
      end
    end
  end

  for (genvar lv = 0; lv < LOCAL_W; lv++) begin : g_fit
    localparam int unsigned WIDTH = PER_RAIL >> (lv + 1);
    always_ff @(posedge clk) begin
      if (!rst_n) fit_valid[lv+1] <= 1'b0;
      else fit_valid[lv+1] <= fit_valid[lv];
      fit_kind[lv+1]  <= fit_kind[lv];
      fit_group[lv+1] <= fit_group[lv];
      fit_level[lv+1] <= fit_level[lv];
      for (int k = 0; k < PRICERS; k++) begin
        for (int i = 0; i < PER_RAIL; i++) begin
          if (i < WIDTH) begin
            fit_sum[lv+1][k][i]  <= fit_sum[lv][k][2*i] + fit_sum[lv][k][2*i+1];
            fit_cool[lv+1][k][i] <= fit_cool[lv][k][2*i] && fit_cool[lv][k][2*i+1];
          end else begin
            fit_sum[lv+1][k][i]  <= '0;
            fit_cool[lv+1][k][i] <= 1'b0;
          end
        end
      end
    end
  end

  // Rail plan, the rail budget sums and their total
  level_t kplan[NUM_RAILS];
  logic [RAIL_SUM_W-1:0] budget_rail[NUM_RAILS];
  logic [POWER_W+CORE_W-1:0] budget_all;

  // Let every rail spend an equal part of the grant that no budget took,
  // within its own budget
  localparam int unsigned SPARE_W = BUDGET_W + 2;
  localparam int unsigned RAILS_W = $clog2(NUM_RAILS);
  logic signed [SPARE_W-1:0] unspent;
  logic signed [SPARE_W-1:0] rail_room[NUM_RAILS];
  logic [SPARE_W-1:0] allowance[NUM_RAILS];
  logic [SPARE_W-1:0] rail_allowed[NUM_RAILS];

  always_ff @(posedge clk) begin
    unspent <= $signed(SPARE_W'(grant_l)) - $signed(SPARE_W'(budget_all));
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [SPARE_W-1:0] share = unspent[SPARE_W-1] ? '0 : SPARE_W'(unspent) >> RAILS_W;
      automatic logic [SPARE_W-1:0] room = rail_room[r][SPARE_W-1] ? '0 : SPARE_W'(rail_room[r]);
      rail_room[r] <= $signed(SPARE_W'(rail_budget_l[r])) - $signed(SPARE_W'(budget_rail[r]));
      allowance[r] <= (share < room) ? share : room;
      rail_allowed[r] <= SPARE_W'(budget_rail[r]) + allowance[r];
    end
  end

  // Plan each rail's voltage from its floor and the own levels of its cores
  // that set it, and start the rail search at the floor. A core priced at
  // wake activity can afford a high level at its own voltage, so it sets the
  // rail only where every core of the rail is priced that way.
  always_ff @(posedge clk) begin
    if (volt_plan) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic logic   all_wake = &wake_l[r*PER_RAIL+:PER_RAIL];
        automatic reach_t reach = reach_of(kfloor[r]);
        for (int j = 0; j < PER_RAIL; j++) begin
          if (all_wake || !wake_l[r*PER_RAIL+j]) reach = reach | reach_of(lo[r*PER_RAIL+j]);
        end
        kplan[r] <= top_of(reach);
        krail[r] <= kfloor[r];
        for (int j = 0; j < PER_RAIL; j++) begin
          rail_pick[r*PER_RAIL+j] <= min_level(lo[r*PER_RAIL+j], kfloor[r]);
        end
        budget_rail[r] <= budget_sum[r];
      end
      budget_all <= budget_total;
    end else if (fit_valid[LOCAL_W]) begin
      automatic logic [GROUP_W-1:0] r = fit_group[LOCAL_W];
      automatic level_t next = krail[r];
      automatic logic taken = 1'b0;
      automatic logic [1:0] best = 2'd0;
      for (int k = 0; k < PRICERS; k++) begin
        automatic logic [LEVEL_W:0] cand = candidate(krail[r], fit_kind[LOCAL_W], k);
        if (cand <= (LEVEL_W + 1)'(kplan[r]) && fit_cool[LOCAL_W][k][0] &&
            SPARE_W'(fit_sum[LOCAL_W][k][0]) <= rail_allowed[r]) begin
          next = cand[LEVEL_W-1:0];
          taken = 1'b1;
          best = 2'(k);
        end
      end
      krail[r] <= next;
      if (taken) begin
        for (int j = 0; j < PER_RAIL; j++) rail_pick[r*PER_RAIL+j] <= fit_level[LOCAL_W][best][j];
      end
    end
  end

endmodule
