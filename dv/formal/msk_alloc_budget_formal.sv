// Allocator budget proof harness

module msk_alloc_budget_formal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [NUM_CORES*POWER_W-1:0] proposed_flat,
    input logic [NUM_CORES*POWER_W-1:0] thermal_flat,
    input budget_t grant,
    input logic [NUM_RAILS*BUDGET_W-1:0] rail_flat
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned LEVELS = CORE_W;
  localparam int unsigned RAIL_LEVELS = LOCAL_W;
  localparam int unsigned DELAY = LEVELS + 1;
  localparam int unsigned CHECK = LEVELS + 2;
  localparam int unsigned OUT = LEVELS + 3;
  localparam int unsigned HISTORY = OUT + LEVELS;
  localparam int unsigned SUM_W = POWER_W + LEVELS;
  localparam int unsigned BOUND_W = BUDGET_W + LEVELS + 1;
  localparam int unsigned STAGES = OUT;
  localparam int unsigned AGE_MAX = HISTORY + 2;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

  // Count cycles from the initial state
  logic [AGE_W-1:0] age = '0;

  always_ff @(posedge clk) begin
    if (age != AGE_W'(AGE_MAX)) age <= age + 1'b1;
  end

  always_comb begin
    if (age == '0) assume (!rst_n);
  end

  // Keep the inputs of the last allocations
  power_t proposed[NUM_CORES];
  power_t thermal[NUM_CORES];
  budget_t rail_budget[NUM_RAILS];
  power_t proposed_hist[1:HISTORY][NUM_CORES];
  power_t thermal_hist[1:HISTORY][NUM_CORES];
  budget_t grant_hist[1:HISTORY];
  budget_t rail_hist[1:HISTORY][NUM_RAILS];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      proposed[c] = proposed_flat[c*POWER_W+:POWER_W];
      thermal[c]  = thermal_flat[c*POWER_W+:POWER_W];
    end
    for (int r = 0; r < NUM_RAILS; r++) rail_budget[r] = rail_flat[r*BUDGET_W+:BUDGET_W];
  end

  always_ff @(posedge clk) begin
    proposed_hist[1] <= proposed;
    thermal_hist[1] <= thermal;
    grant_hist[1] <= grant;
    rail_hist[1] <= rail_budget;
    for (int s = 2; s <= HISTORY; s++) begin
      proposed_hist[s] <= proposed_hist[s-1];
      thermal_hist[s] <= thermal_hist[s-1];
      grant_hist[s] <= grant_hist[s-1];
      rail_hist[s] <= rail_hist[s-1];
    end
  end

  logic out_valid;
  power_t budget[NUM_CORES];
  logic published;
  logic [LEVELS:1] published_hist = '0;

  msk_alloc_guard #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_proposed(proposed),
      .in_thermal(thermal),
      .in_grant(grant),
      .in_rail_budget(rail_budget),
      .out_valid(out_valid),
      .out_budget(budget)
  );

  // Relate each guard stage to the inputs it came from
  logic [DELAY:0] stage_ok;

  always_comb begin
    for (int s = 0; s <= DELAY; s++) begin
      automatic logic fits = 1'b1;
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic power_t  proposed_then = proposed_hist[s+1][c];
        automatic power_t  thermal_then = thermal_hist[s+1][c];
        automatic budget_t pkg_slice = grant_hist[s+1] >> CORE_W;
        automatic budget_t rail_slice = rail_hist[s+1][c/PER_RAIL] >> LOCAL_W;
        automatic power_t  clamped = u_guard.check_clamped[c];
        automatic power_t  fallback = u_guard.check_fallback[c];
        if (s < DELAY) clamped = u_guard.clamped[s][c];
        if (s > 0 && s < DELAY) fallback = u_guard.fallback[s][c];
        fits &= clamped == ((proposed_then < thermal_then) ? proposed_then : thermal_then);
        if (s == 0) begin
          fits &= u_guard.thermal[c] == thermal_then;
          fits &= u_guard.slice[c/PER_RAIL] <= pkg_slice;
          fits &= u_guard.slice[c/PER_RAIL] <= rail_slice;
        end else begin
          fits &= fallback <= thermal_then;
          fits &= BUDGET_W'(fallback) <= pkg_slice;
          fits &= BUDGET_W'(fallback) <= rail_slice;
        end
      end
      if (s < DELAY) begin
        fits &= u_guard.grant[s] == grant_hist[s+1];
        fits &= u_guard.rail_budget[s] == rail_hist[s+1];
      end
      stage_ok[s] = (age <= AGE_W'(s)) || fits;
    end
  end

  always_ff @(posedge clk) begin
    l_stage : assert (&stage_ok);
  end

  // Carry the guard decisions along the published sums
  logic pkg_ok_hist[1:LEVELS+1];
  logic [NUM_RAILS-1:0] rail_ok_hist[1:LEVELS+1];

  always_ff @(posedge clk) begin
    pkg_ok_hist[1]  <= u_guard.pkg_ok;
    rail_ok_hist[1] <= u_guard.rail_ok;
    for (int s = 2; s <= LEVELS + 1; s++) begin
      pkg_ok_hist[s]  <= pkg_ok_hist[s-1];
      rail_ok_hist[s] <= rail_ok_hist[s-1];
    end
  end

  // Sum the clamped budgets alongside the guard and keep the partial sums
  for (genvar lv = 0; lv <= LEVELS; lv++) begin : g_level
    localparam int unsigned WIDTH = NUM_CORES >> lv;
    localparam int unsigned RAIL_SHIFT = (lv <= RAIL_LEVELS) ? RAIL_LEVELS - lv : 0;

    logic [SUM_W-1:0] clamp_sum[WIDTH];
    logic [SUM_W-1:0] clamp_hist[1:STAGES][WIDTH];
    logic [SUM_W-1:0] stage_sum[0:STAGES][WIDTH];
    logic [SUM_W-1:0] out_sum[WIDTH];

    if (lv == 0) begin : g_leaf
      always_comb begin
        for (int c = 0; c < NUM_CORES; c++) begin
          clamp_sum[c] = (proposed_hist[1][c] < thermal_hist[1][c]) ?
              SUM_W'(proposed_hist[1][c]) : SUM_W'(thermal_hist[1][c]);
          out_sum[c] = SUM_W'(budget[c]);
        end
      end
    end else begin : g_node
      always_ff @(posedge clk) begin
        for (int i = 0; i < WIDTH; i++) begin
          clamp_sum[i] <= g_level[lv-1].clamp_sum[2*i] + g_level[lv-1].clamp_sum[2*i+1];
          out_sum[i]   <= g_level[lv-1].out_sum[2*i] + g_level[lv-1].out_sum[2*i+1];
        end
      end
    end

    always_ff @(posedge clk) begin
      clamp_hist[1] <= clamp_sum;
      for (int s = 2; s <= STAGES; s++) clamp_hist[s] <= clamp_hist[s-1];
    end

    always_comb begin
      stage_sum[0] = clamp_sum;
      for (int s = 1; s <= STAGES; s++) stage_sum[s] = clamp_hist[s];
    end

    // Match the guard tree and keep each delayed copy a sum of the level below
    logic tree_ok;

    if (lv == 0) begin : g_leaf_tree
      always_comb begin
        tree_ok = 1'b1;
        for (int s = 0; s <= STAGES; s++) begin
          if (age >= AGE_W'(1 + s)) begin
            for (int c = 0; c < NUM_CORES; c++) begin
              tree_ok &= stage_sum[s][c] == ((proposed_hist[1+s][c] < thermal_hist[1+s][c]) ?
                  SUM_W'(proposed_hist[1+s][c]) : SUM_W'(thermal_hist[1+s][c]));
            end
          end
        end
      end
    end else begin : g_node_tree
      always_comb begin
        tree_ok = 1'b1;
        for (int s = 0; s <= STAGES; s++) begin
          if (age >= AGE_W'(1 + lv + s)) begin
            for (int i = 0; i < WIDTH; i++) begin
              tree_ok &= ((SUM_W + 1)'(stage_sum[s][i]) >> (POWER_W + lv)) == '0;
            end
          end
        end
        if (age >= AGE_W'(1 + lv)) begin
          for (int i = 0; i < WIDTH; i++) tree_ok &= u_guard.u_sum.node[lv][i] == clamp_sum[i];
        end
        for (int s = 0; s < STAGES; s++) begin
          if (age >= AGE_W'(1 + lv + s)) begin
            for (int i = 0; i < WIDTH; i++) begin
              tree_ok &= stage_sum[s][i] ==
                  g_level[lv-1].stage_sum[s+1][2*i] + g_level[lv-1].stage_sum[s+1][2*i+1];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      l_tree : assert (tree_ok);
    end

    // Bound each partial sum by the clamped sum and by the fallback shares
    logic [WIDTH-1:0] below_clamped;
    logic [WIDTH-1:0] below_pkg_share;
    logic [WIDTH-1:0] below_rail_share;

    always_comb begin
      for (int i = 0; i < WIDTH; i++) begin
        automatic int unsigned r = (lv <= RAIL_LEVELS) ? i >> RAIL_SHIFT : 0;
        automatic logic [BOUND_W-1:0] sum = BOUND_W'(out_sum[i]);
        automatic logic [BOUND_W-1:0] pkg_share = BOUND_W'(grant_hist[OUT+lv] >> CORE_W) << lv;
        automatic logic [BOUND_W-1:0] rail_share = BOUND_W'(rail_hist[OUT+lv][r] >> LOCAL_W) << lv;
        below_clamped[i] = out_sum[i] <= stage_sum[OUT-1][i];
        below_pkg_share[i] = pkg_ok_hist[1+lv] || sum <= pkg_share;
        below_rail_share[i] = (lv > RAIL_LEVELS) ||
            (pkg_ok_hist[1+lv] && rail_ok_hist[1+lv][r]) || sum <= rail_share;
      end
    end

    always_ff @(posedge clk) begin
      if (age >= AGE_W'(OUT + lv)) begin
        l_out_clamped : assert (&below_clamped);
        l_out_pkg_share : assert (&below_pkg_share);
        l_out_rail_share : assert (&below_rail_share);
      end
    end
  end

  // Tie the guard decisions to the clamped sums they were made on
  localparam int unsigned PKG_LEVELS = LEVELS - RAIL_LEVELS;

  logic [LEVELS+1:0] pkg_decision_ok;
  logic [RAIL_LEVELS+1:0] rail_decision_ok;
  logic [PKG_LEVELS:1] rail_delay_ok;

  always_comb begin
    for (int j = 0; j <= LEVELS + 1; j++) begin
      automatic logic taken = (j == 0) ? u_guard.pkg_ok : pkg_ok_hist[j];
      pkg_decision_ok[j] = (age < AGE_W'(CHECK + j)) || !taken ||
          BOUND_W'(g_level[LEVELS].stage_sum[1+j][0]) <= BOUND_W'(grant_hist[CHECK+j]);
    end
    for (int j = 0; j <= RAIL_LEVELS + 1; j++) begin
      rail_decision_ok[j] = 1'b1;
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic logic taken = (j == 0) ? u_guard.rail_ok[r] : rail_ok_hist[j][r];
        rail_decision_ok[j] &= (age < AGE_W'(CHECK + j)) || !taken ||
            BOUND_W'(g_level[RAIL_LEVELS].stage_sum[1+PKG_LEVELS+j][r]) <=
            BOUND_W'(rail_hist[CHECK+j][r]);
      end
    end
    for (int s = 1; s <= PKG_LEVELS; s++) begin
      rail_delay_ok[s] = 1'b1;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_delay_ok[s] &= (age < AGE_W'(1 + RAIL_LEVELS + s)) ||
            SUM_W'(u_guard.u_sum.rail_delay[s][r]) == g_level[RAIL_LEVELS].stage_sum[s][r];
      end
    end
  end

  always_ff @(posedge clk) begin
    l_pkg_decision : assert (&pkg_decision_ok);
    l_rail_decision : assert (&rail_decision_ok);
    l_rail_delay : assert (&rail_delay_ok);
  end

  // Bound the age of every valid slot
  logic valid_age_ok;

  always_comb begin
    valid_age_ok = 1'b1;
    for (int s = 0; s < DELAY; s++) valid_age_ok &= !u_guard.valid[s] || age >= AGE_W'(s + 2);
    valid_age_ok &= !u_guard.check_valid || age >= AGE_W'(DELAY + 2);
    valid_age_ok &= !out_valid || age >= AGE_W'(OUT + 1);
    valid_age_ok |= age == '0;
    valid_age_ok &= age <= AGE_W'(AGE_MAX);
    for (int s = 1; s <= LEVELS; s++)
    valid_age_ok &= !published_hist[s] || age >= AGE_W'(OUT + 1 + s);
  end

  always_ff @(posedge clk) begin
    l_valid_age : assert (valid_age_ok);
  end

  // Check the published vector
  logic [NUM_CORES-1:0] thermal_fits;
  logic [NUM_RAILS-1:0] rail_fits;
  logic pkg_fits;

  always_comb begin
    published = rst_n && out_valid;
    for (int c = 0; c < NUM_CORES; c++) thermal_fits[c] = budget[c] <= thermal_hist[OUT][c];
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_fits[r] = BOUND_W'(g_level[RAIL_LEVELS].out_sum[r]) <=
          BOUND_W'(rail_hist[OUT+RAIL_LEVELS][r]);
    end
    pkg_fits = BOUND_W'(g_level[LEVELS].out_sum[0]) <= BOUND_W'(grant_hist[HISTORY]);
  end

  always_ff @(posedge clk) begin
    published_hist <= {published_hist[LEVELS-1:1], published};
  end

  always_ff @(posedge clk) begin
    a_thermal_fit : assert (!published || &thermal_fits);
    a_rail_fit : assert (!published_hist[RAIL_LEVELS] || &rail_fits);
    a_pkg_fit : assert (!published_hist[LEVELS] || pkg_fits);
  end

endmodule
