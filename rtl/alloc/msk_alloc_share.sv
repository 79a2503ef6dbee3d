// Allocator shares and core limits

module msk_alloc_share
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W,
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W
) (
    input logic clk,
    input logic rst_n,
    input logic capture,
    input policy_e policy,
    input logic [POL_COUNT_W-1:0] count,
    input logic [NUM_CORES-1:0] active,
    input level_t ceiling[NUM_CORES],
    input level_t bank_ceiling[NUM_CORES],
    input logic [PKG_SUM_W-1:0] floor_total,
    input logic [RAIL_SUM_W-1:0] floor_rail[NUM_RAILS],
    input power_t floor_price[NUM_CORES],
    input budget_t grant,
    input budget_t rail_budget[NUM_RAILS],
    input power_t thermal[NUM_CORES],
    input demand_entry_t bank[NUM_CORES],
    input key_t demand_total,
    input key_t hold_total,
    input power_t cheap_raise,
    input logic [RAIL_SUM_W-1:0] rail_hold[NUM_RAILS],
    input logic [DEMAND_RECIP_W-1:0] demand_recip,
    input logic [DEMAND_SHIFT_W-1:0] demand_shift,
    output logic out_valid,
    output power_t core_budget[NUM_CORES],
    output limit_e binding[NUM_CORES],
    output logic present_shares,
    output logic pkg_floored,
    output logic [NUM_RAILS-1:0] rail_floored,
    output logic [NUM_CORES-1:0] thermal_floored
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LATENCY = 10;
  localparam int unsigned REM_W = BUDGET_W + 1;
  localparam int unsigned ROOM_W = BUDGET_W + 2;
  localparam int unsigned CUT_W = RANK_W + 2;
  localparam int unsigned OPEN_COUNT_W = CORE_W + 1;
  localparam int unsigned RAIL_COUNT_W = LOCAL_W + 1;
  localparam int unsigned NUM_CLASSES = 1 << CLASS_W;
  localparam int unsigned DEMAND_STEPS = 4;
  localparam power_t POWER_MAX = '1;

  // Step the pipeline strobes
  logic [LATENCY:1] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-1:1], capture};
    end
  end

  assign out_valid = stage_valid[LATENCY];

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------

  // Latch the policy and its count
  policy_e policy_q;
  logic [POL_COUNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      policy_q <= POLICY_EQUAL;
      count_q  <= '0;
    end else if (capture) begin
      policy_q <= policy;
      count_q  <= count;
    end
  end

  // Latch the core inputs and take the remainders above the floor sums
  logic [NUM_CORES-1:0] active_q;
  logic [NUM_CORES-1:0] risen;
  power_t floor_q[NUM_CORES];
  power_t thermal_q[NUM_CORES];
  logic [REM_W-1:0] pkg_difference;
  logic [REM_W-1:0] rail_difference[NUM_RAILS];
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_RAILS-1:0] rail_carry_out;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [REM_W-1:0] remainder;
  logic signed [REM_W-1:0] rail_remainder[NUM_RAILS];
  budget_t pkg_slice;
  budget_t rail_slice[NUM_RAILS];
  key_t hold_q;
  logic [NUM_CORES-1:0] thermal_over;
  logic signed [CUT_W-1:0] cut_start;

  // Subtract the floor sum from the grant in two halves side by side, and
  // pick the upper half by the lower half's carry. Both upper halves are kept,
  // because synthesis otherwise turns the pick back into a carry chain.
  localparam int unsigned REM_LOW_W = REM_W / 2;

  logic [REM_W-1:0] grant_wide;
  logic [REM_W-1:0] floor_inverted;
  logic [REM_LOW_W:0] pkg_low;
  (* keep *) logic [REM_W-REM_LOW_W-1:0] pkg_high_plain;
  (* keep *) logic [REM_W-REM_LOW_W-1:0] pkg_high_raised;

  assign grant_wide = {1'b0, grant};
  assign floor_inverted = ~{1'b0, BUDGET_W'(floor_total)};
  assign pkg_low = {1'b0, grant_wide[REM_LOW_W-1:0]} + {1'b0, floor_inverted[REM_LOW_W-1:0]} +
      (REM_LOW_W + 1)'(1);
  assign pkg_high_plain = grant_wide[REM_W-1:REM_LOW_W] + floor_inverted[REM_W-1:REM_LOW_W];
  assign pkg_high_raised = grant_wide[REM_W-1:REM_LOW_W] + floor_inverted[REM_W-1:REM_LOW_W] +
      (REM_W - REM_LOW_W)'(1);
  assign pkg_difference = {
    pkg_low[REM_LOW_W] ? pkg_high_raised : pkg_high_plain, pkg_low[REM_LOW_W-1:0]
  };

  // Subtract the floor sums from the rail budgets
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_difference
    msk_select_add #(
        .WIDTH(REM_W),
        .SEGMENTS(3)
    ) u_difference (
        .left({1'b0, rail_budget[r]}),
        .right(~{1'b0, BUDGET_W'(floor_rail[r])}),
        .carry_in(1'b1),
        .sum(rail_difference[r]),
        .carry_out(rail_carry_out[r])
    );
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      active_q <= active;
      for (int c = 0; c < NUM_CORES; c++) begin
        risen[c] <= active[c] && (ceiling[c] > bank_ceiling[c]) &&
            (policy inside {POLICY_EQUAL, POLICY_HYBRID});
      end
      remainder <= pkg_difference;
      pkg_slice <= grant >> CORE_W;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_remainder[r] <= rail_difference[r];
        rail_slice[r] <= rail_budget[r] >> LOCAL_W;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        floor_q[c] <= floor_price[c];
        thermal_q[c] <= thermal[c];
        thermal_over[c] <= floor_price[c] > thermal[c];
      end
      hold_q <= hold_total;
      cut_start <= $signed(CUT_W'(NUM_CORES)) - $signed({2'b0, count});
    end
  end

  // Read the floored scopes from the remainders' signs
  logic pkg_short;
  logic [NUM_RAILS-1:0] rail_short;

  always_comb begin
    pkg_short = remainder[REM_W-1];
    for (int r = 0; r < NUM_RAILS; r++) rail_short[r] = rail_remainder[r][REM_W-1];
  end

  // ---------------------------------------------------------------------------
  // Keys against the remainders
  // ---------------------------------------------------------------------------

  logic priority_policy;
  logic gradient_policy;
  key_t pkg_key[NUM_CORES];
  rank_t raise_rank[NUM_CORES];
  rank_t cut_rank[NUM_CORES];
  key_t cut_key[NUM_CORES];
  key_t prefix[NUM_CORES];

  // Pick the keys of the latched policy
  always_comb begin
    priority_policy = policy_q == POLICY_PRIORITY;
    gradient_policy = policy_q == POLICY_GRADIENT;
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_key[c] = priority_policy ? bank[c].priority_key : bank[c].equal_key;
      raise_rank[c] = gradient_policy ? bank[c].gradient_rank : bank[c].power_rank;
      cut_rank[c] = gradient_policy ? bank[c].gradient_cut_rank : bank[c].power_cut_rank;
      cut_key[c] = gradient_policy ? bank[c].gradient_cut_key : bank[c].power_cut_key;
      prefix[c] = gradient_policy ? bank[c].gradient_key : bank[c].power_key;
    end
  end

  // Compare the keys with the remainders. The compares ignore the remainder's
  // sign, because the shares of a floored scope are never used.
  logic [NUM_CORES-1:0] pkg_sat;
  logic [NUM_CORES-1:0] rail_sat;
  logic [NUM_CORES-1:0] raise_ranked;
  logic [NUM_CORES-1:0] cut_ranked;
  logic [ROOM_W-1:0] raise_difference;
  logic [ROOM_W-1:0] cut_difference;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] room_carry_out;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ROOM_W-1:0] raise_room;
  logic signed [ROOM_W-1:0] cut_need;

  // Subtract the held prices and the remainder both ways
  msk_select_add #(
      .WIDTH(ROOM_W),
      .SEGMENTS(2)
  ) u_raise_difference (
      .left(ROOM_W'(remainder)),
      .right(~{2'b0, hold_q}),
      .carry_in(1'b1),
      .sum(raise_difference),
      .carry_out(room_carry_out[0])
  );

  msk_select_add #(
      .WIDTH(ROOM_W),
      .SEGMENTS(2)
  ) u_cut_difference (
      .left({2'b0, hold_q}),
      .right(~ROOM_W'(remainder)),
      .carry_in(1'b1),
      .sum(cut_difference),
      .carry_out(room_carry_out[1])
  );

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_sat[c] <= (pkg_key[c] <= remainder[KEY_W-1:0]) && !risen[c];
      rail_sat[c] <= (bank[c].rail_key <= rail_remainder[c/PER_RAIL][KEY_W-1:0]) && !risen[c];
      raise_ranked[c] <= bank[c].can_raise && (raise_rank[c] < count_q);
      cut_ranked[c] <= bank[c].can_cut && ($signed({2'b0, cut_rank[c]}) >= cut_start);
    end
    raise_room <= raise_difference;
    cut_need   <= cut_difference;
  end

  // Cut the ranked cores from the top of the cut order until their savings
  // cover the held prices' excess over the remainder
  logic [NUM_CORES-1:0] cut;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      cut[c] <= cut_ranked[c] && ($signed({2'b0, cut_key[c]}) < cut_need);
    end
  end

  logic room_short;
  assign room_short = raise_room[ROOM_W-1];

  // ---------------------------------------------------------------------------
  // Band of Power and Gradient
  // ---------------------------------------------------------------------------

  // Check the held levels against every rail and thermal budget
  logic [NUM_RAILS-1:0] rail_holds;
  logic [POWER_W:0] thermal_room[NUM_CORES];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_holds[r] <= $signed(REM_W'(rail_hold[r])) <= rail_remainder[r];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      thermal_room[c] <= {1'b0, thermal_q[c]} - {1'b0, floor_q[c]};
    end
  end

  // Compare the unspent grant with the cheapest raise that lifts no rail
  logic gap_inside;
  logic rails_inside;
  logic [NUM_CORES-1:0] core_inside;
  logic band;

  always_ff @(posedge clk) begin
    gap_inside   <= !room_short && (raise_room < $signed(ROOM_W'(cheap_raise)));
    rails_inside <= &rail_holds;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_inside[c] <= (bank[c].hold == '0) ||
          (!thermal_room[c][POWER_W] && (bank[c].hold <= thermal_room[c][POWER_W-1:0]));
    end
    band <= gap_inside && rails_inside && (&core_inside);
  end

  // ---------------------------------------------------------------------------
  // Served demand, cut savings and open cores
  // ---------------------------------------------------------------------------

  // Gate the demands and savings into the sums
  logic [NUM_CORES-1:0][ PKG_SUM_W-1:0] pkg_term;
  logic [NUM_CORES-1:0][ PKG_SUM_W-1:0] cut_term;
  logic [ PER_RAIL-1:0][RAIL_SUM_W-1:0] rail_term[NUM_RAILS];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_term[c] = (active_q[c] && pkg_sat[c]) ? PKG_SUM_W'(bank[c].demand) : '0;
      cut_term[c] = cut[c] ? PKG_SUM_W'(bank[c].saving) : '0;
      rail_term[c/PER_RAIL][c%PER_RAIL] =
          (active_q[c] && rail_sat[c]) ? RAIL_SUM_W'(bank[c].demand) : '0;
    end
  end

  // Reduce each sum to two rows
  logic [ PKG_SUM_W-1:0] pkg_save_sum;
  logic [ PKG_SUM_W-1:0] pkg_save_carry;
  logic [ PKG_SUM_W-1:0] cut_save_sum;
  logic [ PKG_SUM_W-1:0] cut_save_carry;
  logic [RAIL_SUM_W-1:0] rail_save_sum  [NUM_RAILS];
  logic [RAIL_SUM_W-1:0] rail_save_carry[NUM_RAILS];

  msk_csa_tree #(
      .ROWS (NUM_CORES),
      .WIDTH(PKG_SUM_W)
  ) u_pkg_csa (
      .rows (pkg_term),
      .sum  (pkg_save_sum),
      .carry(pkg_save_carry)
  );

  msk_csa_tree #(
      .ROWS (NUM_CORES),
      .WIDTH(PKG_SUM_W)
  ) u_cut_csa (
      .rows (cut_term),
      .sum  (cut_save_sum),
      .carry(cut_save_carry)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_csa
    msk_csa_tree #(
        .ROWS (PER_RAIL),
        .WIDTH(RAIL_SUM_W)
    ) u_csa (
        .rows (rail_term[r]),
        .sum  (rail_save_sum[r]),
        .carry(rail_save_carry[r])
    );
  end

  // Find the open cores of the lowest open class
  logic [  NUM_CORES-1:0] open_core;
  logic [NUM_CLASSES-1:0] open_class;
  logic [  NUM_CORES-1:0] lowest_class;

  always_comb begin
    open_core  = active_q & ~pkg_sat;
    open_class = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (open_core[c]) open_class[bank[c].class_id] = 1'b1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic logic [NUM_CLASSES-1:0] below = (NUM_CLASSES'(1) << bank[c].class_id) - 1'b1;
      lowest_class[c] = open_core[c] && !(|(open_class & below));
    end
  end

  // Register the rows, the open cores and the raise picks
  logic [ PKG_SUM_W-1:0] pkg_part_sum;
  logic [ PKG_SUM_W-1:0] pkg_part_carry;
  logic [ PKG_SUM_W-1:0] cut_part_sum;
  logic [ PKG_SUM_W-1:0] cut_part_carry;
  logic [RAIL_SUM_W-1:0] rail_part_sum  [NUM_RAILS];
  logic [RAIL_SUM_W-1:0] rail_part_carry[NUM_RAILS];
  logic [ NUM_CORES-1:0] water_core;
  logic [ NUM_CORES-1:0] rail_open;
  logic [ NUM_CORES-1:0] raise_fit;

  always_ff @(posedge clk) begin
    pkg_part_sum <= pkg_save_sum;
    pkg_part_carry <= pkg_save_carry;
    cut_part_sum <= cut_save_sum;
    cut_part_carry <= cut_save_carry;
    rail_part_sum <= rail_save_sum;
    rail_part_carry <= rail_save_carry;
    water_core <= priority_policy ? lowest_class : open_core;
    rail_open <= active_q & ~rail_sat;
    for (int c = 0; c < NUM_CORES; c++) begin
      raise_fit[c] <= raise_ranked[c] && (prefix[c] <= raise_room[KEY_W-1:0]);
    end
  end

  // Count the cores left to the water levels
  logic [NUM_CORES-1:0][OPEN_COUNT_W-1:0] count_term;
  logic [OPEN_COUNT_W-1:0] count_save_sum;
  logic [OPEN_COUNT_W-1:0] count_save_carry;
  logic [PER_RAIL-1:0][RAIL_COUNT_W-1:0] rail_count_term[NUM_RAILS];
  logic [RAIL_COUNT_W-1:0] rail_count_sum[NUM_RAILS];
  logic [RAIL_COUNT_W-1:0] rail_count_carry[NUM_RAILS];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      count_term[c] = OPEN_COUNT_W'(water_core[c]);
      rail_count_term[c/PER_RAIL][c%PER_RAIL] = RAIL_COUNT_W'(rail_open[c]);
    end
  end

  msk_csa_tree #(
      .ROWS (NUM_CORES),
      .WIDTH(OPEN_COUNT_W)
  ) u_count_csa (
      .rows (count_term),
      .sum  (count_save_sum),
      .carry(count_save_carry)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_count
    msk_csa_tree #(
        .ROWS (PER_RAIL),
        .WIDTH(RAIL_COUNT_W)
    ) u_csa (
        .rows (rail_count_term[r]),
        .sum  (rail_count_sum[r]),
        .carry(rail_count_carry[r])
    );
  end

  // Finish the sums and counts
  logic [PKG_SUM_W-1:0] served;
  logic [PKG_SUM_W-1:0] cut_total;
  logic [RAIL_SUM_W-1:0] rail_served[NUM_RAILS];
  logic [OPEN_COUNT_W-1:0] water_count;
  logic [RAIL_COUNT_W-1:0] rail_water_count[NUM_RAILS];

  always_ff @(posedge clk) begin
    served <= pkg_part_sum + pkg_part_carry;
    cut_total <= cut_part_sum + cut_part_carry;
    water_count <= count_save_sum + count_save_carry;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_served[r] <= rail_part_sum[r] + rail_part_carry[r];
      rail_water_count[r] <= rail_count_sum[r] + rail_count_carry[r];
    end
  end

  // Decide whether the cut leaves the held cores within the remainder
  logic signed [ROOM_W-1:0] cut_room;
  logic cut_fits;

  assign cut_room = raise_room + $signed(ROOM_W'(cut_total));

  always_ff @(posedge clk) begin
    cut_fits <= !cut_room[ROOM_W-1];
  end

  // ---------------------------------------------------------------------------
  // Water levels
  // ---------------------------------------------------------------------------

  // Fill the package and every rail to its water level
  budget_t water_level;
  budget_t rail_level  [NUM_RAILS];

  msk_alloc_water #(
      .MAX_COUNT(NUM_CORES),
      .VALUE_W  (BUDGET_W),
      .SERVED_W (PKG_SUM_W)
  ) u_pkg_water (
      .clk(clk),
      .remainder(remainder),
      .served(served),
      .count(water_count),
      .level(water_level)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_water
    msk_alloc_water #(
        .MAX_COUNT(PER_RAIL),
        .VALUE_W  (BUDGET_W),
        .SERVED_W (RAIL_SUM_W)
    ) u_water (
        .clk(clk),
        .remainder(rail_remainder[r]),
        .served(rail_served[r]),
        .count(rail_water_count[r]),
        .level(rail_level[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Demand-weighted shares
  // ---------------------------------------------------------------------------

  // Scale every demand by the remainder's part of the total demand, and add the floor prices
  power_t demand[NUM_CORES];
  power_t demand_limit[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) demand[c] = bank[c].demand;
  end

  msk_alloc_share_demand #(
      .NUM_CORES(NUM_CORES),
      .STEPS(DEMAND_STEPS)
  ) u_demand (
      .clk(clk),
      .rst_n(rst_n),
      .capture(capture),
      .remainder(pkg_difference),
      .demand_total(demand_total),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift),
      .demand(demand),
      .floor_price(floor_q),
      .limit(demand_limit)
  );

  // ---------------------------------------------------------------------------
  // Shares
  // ---------------------------------------------------------------------------

  // Take every core's held price less its saving in two halves side by side,
  // kept apart as in the package difference
  localparam int unsigned CUT_LOW_W = POWER_W / 2;

  power_t cut_share[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_cut_share
    power_t saving_inverted;
    logic [CUT_LOW_W:0] low;
    (* keep *) logic [POWER_W-CUT_LOW_W-1:0] high_plain;
    (* keep *) logic [POWER_W-CUT_LOW_W-1:0] high_raised;

    assign saving_inverted = ~bank[c].saving;
    assign low = {1'b0, bank[c].hold[CUT_LOW_W-1:0]} + {1'b0, saving_inverted[CUT_LOW_W-1:0]} +
        (CUT_LOW_W + 1)'(1);
    assign high_plain = bank[c].hold[POWER_W-1:CUT_LOW_W] + saving_inverted[POWER_W-1:CUT_LOW_W];
    assign high_raised = bank[c].hold[POWER_W-1:CUT_LOW_W] + saving_inverted[POWER_W-1:CUT_LOW_W] +
        (POWER_W - CUT_LOW_W)'(1);
    assign cut_share[c] = {low[CUT_LOW_W] ? high_raised : high_plain, low[CUT_LOW_W-1:0]};
  end

  // Select the share of the latched policy. An inactive core keeps its package
  // share, because its rail share of 0 already holds its budget at its floor price.
  power_t share[NUM_CORES];
  power_t rail_share[NUM_CORES];

  // Raise the rail share to the held share inside the band. The water level
  // fills on demand and would cut a core held above it.
  logic held_band;
  assign held_band = (policy_q inside {POLICY_POWER, POLICY_GRADIENT}) && !room_short && band;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic power_t need = bank[c].demand;
      automatic budget_t rail_water = rail_level[c/PER_RAIL];
      // Give a core whose ceiling rose the water level, clipped to the share width
      automatic
      power_t
      water_top = (water_level > BUDGET_W'(POWER_MAX)) ? POWER_MAX : POWER_W'(water_level);
      automatic
      power_t
      rail_top = (rail_water > BUDGET_W'(POWER_MAX)) ? POWER_MAX : POWER_W'(rail_water);
      automatic power_t filled = (risen[c] || BUDGET_W'(need) > water_level) ? water_top : need;
      automatic logic rail_cut = risen[c] || BUDGET_W'(need) > rail_water;
      automatic power_t rail_filled = rail_cut ? rail_top : need;
      automatic
      logic
      hold_above = (rail_sat[c] || !rail_cut) ? bank[c].hold > need :
          BUDGET_W'(bank[c].hold) > rail_water;
      automatic power_t water_share = pkg_sat[c] ? need : filled;
      automatic power_t value;
      case (policy_q)
        POLICY_PRIORITY: value = pkg_sat[c] ? need : (water_core[c] ? filled : '0);
        POLICY_POWER, POLICY_GRADIENT: begin
          if (!room_short) value = (raise_fit[c] && !band) ? bank[c].raise : bank[c].hold;
          else if (cut_fits) value = cut[c] ? cut_share[c] : bank[c].hold;
          else value = water_share;
        end
        default: value = water_share;
      endcase
      share[c] <= value;
      if (!active_q[c]) rail_share[c] <= '0;
      else if (held_band && hold_above) rail_share[c] <= bank[c].hold;
      else rail_share[c] <= rail_sat[c] ? need : rail_filled;
    end
  end

  // ---------------------------------------------------------------------------
  // Package and rail limits
  // ---------------------------------------------------------------------------

  // Add the shares to the floor prices, or hold floored scopes at the floor
  power_t pkg_limit [NUM_CORES];
  power_t rail_limit[NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic logic [POWER_W:0] pkg_total = {1'b0, floor_q[c]} + {1'b0, share[c]};
      automatic logic [POWER_W:0] rail_total = {1'b0, floor_q[c]} + {1'b0, rail_share[c]};
      automatic budget_t fp = BUDGET_W'(floor_q[c]);
      automatic budget_t rail_cap = rail_slice[c/PER_RAIL];
      if (pkg_short) pkg_limit[c] <= (pkg_slice < fp) ? POWER_W'(pkg_slice) : floor_q[c];
      else pkg_limit[c] <= pkg_total[POWER_W] ? '1 : pkg_total[POWER_W-1:0];
      if (rail_short[c/PER_RAIL])
        rail_limit[c] <= (rail_cap < fp) ? POWER_W'(rail_cap) : floor_q[c];
      else rail_limit[c] <= rail_total[POWER_W] ? '1 : rail_total[POWER_W-1:0];
    end
  end

  // Pick the tightest limit, narrower scope on a tie
  logic demand_policy;
  power_t pkg_bound[NUM_CORES];

  always_comb begin
    demand_policy = (policy_q == POLICY_DEMAND) && !pkg_short;
    for (int c = 0; c < NUM_CORES; c++) begin
      pkg_bound[c] = demand_policy ? demand_limit[c] : pkg_limit[c];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[LATENCY-1]) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic logic thermal_rail = thermal_q[c] <= rail_limit[c];
        automatic logic thermal_pkg = thermal_q[c] <= pkg_bound[c];
        automatic logic rail_pkg = rail_limit[c] <= pkg_bound[c];
        if (thermal_rail && thermal_pkg) begin
          core_budget[c] <= thermal_q[c];
          binding[c] <= LIMIT_THERMAL;
        end else if (rail_pkg) begin
          core_budget[c] <= rail_limit[c];
          binding[c] <= LIMIT_RAIL;
        end else begin
          core_budget[c] <= pkg_bound[c];
          binding[c] <= LIMIT_PACKAGE;
        end
      end
    end
  end

  // Publish the floored flags with the budgets, and whether the shares are
  // the prices of the present levels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_shares <= 1'b0;
      pkg_floored <= 1'b0;
      rail_floored <= '0;
      thermal_floored <= '0;
    end else if (stage_valid[LATENCY-1]) begin
      present_shares <= (policy_q inside {POLICY_POWER, POLICY_GRADIENT}) && (!room_short || cut_fits);
      pkg_floored <= pkg_short;
      rail_floored <= rail_short;
      thermal_floored <= thermal_over;
    end
  end

endmodule
