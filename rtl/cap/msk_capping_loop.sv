// Capping loop

module msk_capping_loop
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    msk_cfg_if.cap cfg,
    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.capping budget,
    msk_railstate_if.consumer rail,
    msk_status_if.cap status
);

  localparam int unsigned NUM_SCOPES = 1 + NUM_RAILS + NUM_CORES;
  localparam int unsigned SCOPE_W = $clog2(NUM_SCOPES);
  localparam int unsigned RAIL_BASE = 1;
  localparam int unsigned CORE_BASE = 1 + NUM_RAILS;
  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES);
  localparam logic [SCOPE_W-1:0] LAST_SCOPE = SCOPE_W'(NUM_SCOPES - 1);
  localparam logic [SCOPE_W-1:0] PKG_SCOPE = '0;
  localparam logic [SCOPE_W-1:0] FIRST_SCOPE = SCOPE_W'(RAIL_BASE);

  // Hybrid trim: rail minimum tree, shortfall, product, clamp
  localparam int unsigned MIN_LEVELS = $clog2(NUM_RAILS);
  localparam int unsigned MIN_SLOTS = 1 << MIN_LEVELS;
  localparam int unsigned DIFF_W = VDIFF_W + 1;
  localparam int unsigned SHORTFALL_W = VDIFF_W;
  localparam int unsigned PRODUCT_W = GAIN_W + SHORTFALL_W;
  localparam int unsigned PRODUCT_SEGMENTS = 3;
  localparam int unsigned TRIM_SHIFT = 8;
  localparam int unsigned KEPT_W = BUDGET_W - TRIM_SHIFT;
  localparam int unsigned ROOM_W = KEPT_W + 1;
  localparam int unsigned ROOM_LOW_W = ROOM_W / 2;
  localparam int unsigned ROOM_HIGH_W = ROOM_W - ROOM_LOW_W;
  localparam int unsigned TRIM_DELAY = MIN_LEVELS + 4;

  typedef logic signed [PKG_POWER_W:0] delta_t;
  typedef logic signed [VDIFF_W-1:0] margin_t;

  localparam margin_t MARGIN_TOP = {1'b0, {(VDIFF_W - 1) {1'b1}}};

  logic loop_en;
  logic start;

  // Period snapshot
  budget_t snap_pkg_meas;
  delta_t snap_pkg_delta;
  rail_current_t [NUM_RAILS-1:0] snap_rail_meas;
  delta_t [NUM_RAILS-1:0] snap_rail_delta;
  temp_t [NUM_CORES-1:0] snap_temp;
  logic snap_pkg_floored;
  logic snap_pkg_saturated;
  logic snap_pkg_moves_used;
  logic [NUM_RAILS-1:0] snap_rail_moves_used;
  logic [NUM_CORES-1:0] snap_core_moves_used;
  logic [NUM_RAILS-1:0] snap_rail_floored;
  logic [NUM_RAILS-1:0] snap_rail_saturated;
  logic [NUM_CORES-1:0] snap_core_floored;
  logic [NUM_CORES-1:0] snap_core_saturated;
  budget_t snap_pkg_priced;
  budget_t [NUM_RAILS-1:0] snap_rail_priced;
  power_t [NUM_CORES-1:0] snap_core_priced;
  budget_t snap_pkg_limit;
  rail_current_t [NUM_RAILS-1:0] snap_rail_limit;
  temp_t snap_therm_limit;
  gain_t snap_kp_pkg;
  gain_t snap_ki_pkg;
  gain_t snap_kp_rail;
  gain_t snap_ki_rail;
  gain_t snap_kp_therm;
  gain_t snap_ki_therm;
  budget_t snap_pkg_max;
  budget_t snap_rail_max;
  power_t snap_core_max;
  margin_t [NUM_RAILS-1:0] snap_rail_low;
  logic snap_hybrid;
  gain_t snap_trim_gain;
  logic signed [VRAIL_W-1:0] snap_guard;
  logic use_pred;

  // Hybrid trim state
  margin_t [NUM_RAILS-1:0] rail_low_q;
  margin_t smallest;
  logic signed [DIFF_W-1:0] shortfall_diff;
  logic [SHORTFALL_W-1:0] shortfall_q;
  logic [PRODUCT_W-1:0] product_sum;
  logic [PRODUCT_W-1:0] product_carry;
  logic [PRODUCT_W-1:0] product_sum_q;
  logic [PRODUCT_W-1:0] product_carry_q;
  logic [PRODUCT_W-1:0] product_full;
  logic [PRODUCT_W-1:0] product_q;

  // The product fits its width, so the carry out is always 0
  // verilator lint_off UNUSEDSIGNAL
  logic product_full_carry;
  // verilator lint_on UNUSEDSIGNAL
  logic [TRIM_DELAY-1:0] trim_due_q;
  logic trim_over;
  logic [ROOM_W-1:0] trim_room;
  budget_t pkg_trim_q;
  budget_t pkg_setpoint_q;

  // Loop state
  logic pred_seen_q;
  logic fresh_q;
  logic busy_q;
  logic [SCOPE_W-1:0] issue_q;
  budget_t [NUM_SCOPES-1:0] integ_q;
  logic [NUM_SCOPES-1:0] high_q;
  logic [NUM_SCOPES-1:0] low_q;
  logic valid_q;

  // Pad the loop state to every scope code, so that no read passes the end
  localparam int unsigned SCOPE_SLOTS = 1 << SCOPE_W;

  budget_t [SCOPE_SLOTS-1:0] integ_view;
  logic [SCOPE_SLOTS-1:0] high_view;
  logic [SCOPE_SLOTS-1:0] low_view;

  always_comb begin
    integ_view = '0;
    integ_view[NUM_SCOPES-1:0] = integ_q;
    high_view = '0;
    high_view[NUM_SCOPES-1:0] = high_q;
    low_view = '0;
    low_view[NUM_SCOPES-1:0] = low_q;
  end

  // Results
  budget_t pkg_grant_q;
  budget_t [NUM_RAILS-1:0] rail_budget_q;
  power_t [NUM_CORES-1:0] thermal_budget_q;

  // Issue operands
  logic [RAIL_IDX_W-1:0] rail_idx;
  logic [CORE_IDX_W-1:0] core_idx;
  logic is_rail;
  logic is_core;
  logic op_thermal;
  budget_t op_limit;
  budget_t op_meas;
  delta_t op_delta;
  gain_t op_kp;
  gain_t op_ki;
  budget_t op_max;
  budget_t op_integ;
  logic op_block_up;
  logic op_block_down;
  logic op_clamp;
  budget_t op_priced;
  logic op_moves;

  logic integ_valid;
  logic [SCOPE_W-1:0] integ_scope;
  budget_t integ_value;
  logic out_valid;
  logic [SCOPE_W-1:0] out_scope;
  budget_t out_value;
  logic out_high;
  logic out_low;

  assign loop_en = cfg.loop_en;

  // Period timer
  msk_cap_period u_period (
      .clk(clk),
      .rst_n(rst_n),
      .enable(loop_en),
      .start(start)
  );

  // Track the first predictor update since enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_seen_q <= 1'b0;
    end else if (!loop_en) begin
      pred_seen_q <= 1'b0;
    end else if (budget.pred_valid) begin
      pred_seen_q <= 1'b1;
    end
  end

  assign use_pred = pred_seen_q || budget.pred_valid;

  // Latch measurements and settings at the period start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_pkg_meas <= '0;
      snap_pkg_delta <= '0;
      snap_rail_meas <= '0;
      snap_rail_delta <= '0;
      snap_temp <= '0;
      snap_pkg_floored <= 1'b0;
      snap_pkg_saturated <= 1'b0;
      snap_pkg_moves_used <= 1'b0;
      snap_rail_moves_used <= '0;
      snap_core_moves_used <= '0;
      snap_rail_floored <= '0;
      snap_rail_saturated <= '0;
      snap_core_floored <= '0;
      snap_core_saturated <= '0;
      snap_pkg_priced <= '0;
      snap_rail_priced <= '0;
      snap_core_priced <= '0;
      snap_pkg_limit <= '0;
      snap_rail_limit <= '0;
      snap_therm_limit <= '0;
      snap_kp_pkg <= '0;
      snap_ki_pkg <= '0;
      snap_kp_rail <= '0;
      snap_ki_rail <= '0;
      snap_kp_therm <= '0;
      snap_ki_therm <= '0;
      snap_pkg_max <= '0;
      snap_rail_max <= '0;
      snap_core_max <= '0;
      snap_rail_low <= '0;
      snap_hybrid <= 1'b0;
      snap_trim_gain <= '0;
      snap_guard <= '0;
    end else if (start) begin
      snap_pkg_meas  <= est.pkg_power;
      snap_pkg_delta <= use_pred ? budget.pkg_pred_delta : '0;
      snap_rail_meas <= est.rail_current;
      for (int r = 0; r < NUM_RAILS; r++) begin
        snap_rail_delta[r] <= use_pred ? delta_t'(budget.rail_pred_delta[r]) : '0;
      end
      snap_temp <= temp.temp;
      snap_pkg_floored <= budget.pkg_floored;
      snap_pkg_saturated <= budget.pkg_saturated;
      snap_pkg_moves_used <= budget.pkg_moves_used;
      snap_rail_moves_used <= budget.rail_moves_used;
      snap_core_moves_used <= budget.thermal_moves_used;
      snap_rail_floored <= budget.rail_floored;
      snap_rail_saturated <= budget.rail_saturated;
      snap_core_floored <= budget.thermal_floored;
      snap_core_saturated <= budget.thermal_saturated;
      snap_pkg_priced <= budget.pkg_priced;
      for (int r = 0; r < NUM_RAILS; r++) begin
        snap_rail_priced[r] <= budget.rail_priced[r];
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        snap_core_priced[c] <= budget.thermal_priced[c];
      end
      snap_pkg_limit <= cfg.pkg_limit;
      snap_rail_limit <= cfg.rail_limit;
      snap_therm_limit <= cfg.therm_limit;
      snap_kp_pkg <= cfg.kp_pkg;
      snap_ki_pkg <= cfg.ki_pkg;
      snap_kp_rail <= cfg.kp_rail;
      snap_ki_rail <= cfg.ki_rail;
      snap_kp_therm <= cfg.kp_therm;
      snap_ki_therm <= cfg.ki_therm;
      snap_pkg_max <= cfg.pkg_max;
      snap_rail_max <= cfg.rail_max;
      snap_core_max <= cfg.core_max;
      snap_rail_low <= rail_low_q;
      // Keep the limit in the first period after enable, which has no whole period of margins before it
      snap_hybrid <= (cfg.policy == POLICY_HYBRID) && !fresh_q;
      snap_trim_gain <= cfg.pol_gain;
      snap_guard <= $signed(cfg.pol_guard);
    end
  end

  // Keep each rail's smallest margin of the period, restarting in the start cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_low_q <= {NUM_RAILS{MARGIN_TOP}};
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (start || (margin_t'(rail.margin[r]) < rail_low_q[r])) begin
          rail_low_q[r] <= margin_t'(rail.margin[r]);
        end
      end
    end
  end

  // Reduce the latched rail minimums, one tree level per cycle
  if (MIN_LEVELS == 0) begin : g_one_rail
    assign smallest = snap_rail_low[0];
  end else begin : g_min_tree
    margin_t [  MIN_SLOTS-1:0] leaves;
    margin_t [2*MIN_SLOTS-2:0] tree;
    margin_t [  MIN_SLOTS-2:0] node_q;

    // Pad missing rails with the top margin, which never wins
    always_comb begin
      leaves = {MIN_SLOTS{MARGIN_TOP}};
      for (int r = 0; r < NUM_RAILS; r++) leaves[r] = snap_rail_low[r];
      tree = {leaves, node_q};
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < MIN_SLOTS - 1; n++) begin
        node_q[n] <= (tree[2*n+2] < tree[2*n+1]) ? tree[2*n+2] : tree[2*n+1];
      end
    end

    assign smallest = node_q[0];
  end

  // Shortfall below the signed guard, 0 unless the hybrid trim applies
  assign shortfall_diff = DIFF_W'(snap_guard) - DIFF_W'(smallest);

  always_ff @(posedge clk) begin
    if (snap_hybrid && !shortfall_diff[DIFF_W-1]) begin
      shortfall_q <= SHORTFALL_W'(shortfall_diff);
    end else begin
      shortfall_q <= '0;
    end
  end

  // Multiply the gain by the shortfall, leaving the product in carry-save form
  msk_csa_multiply #(
      .LEFT_W(GAIN_W),
      .RIGHT_W(SHORTFALL_W),
      .PRODUCT_W(PRODUCT_W)
  ) u_trim_multiply (
      .left (snap_trim_gain),
      .right(shortfall_q),
      .sum  (product_sum),
      .carry(product_carry)
  );

  always_ff @(posedge clk) begin
    product_sum_q   <= product_sum;
    product_carry_q <= product_carry;
  end

  // Add the sum and carry into the trim before the clamp
  msk_select_add #(
      .WIDTH(PRODUCT_W),
      .SEGMENTS(PRODUCT_SEGMENTS)
  ) u_trim_add (
      .left(product_sum_q),
      .right(product_carry_q),
      .carry_in(1'b0),
      .sum(product_full),
      .carry_out(product_full_carry)
  );

  always_ff @(posedge clk) begin
    product_q <= product_full;
  end

  // Subtract by halves, the lower borrow picking the upper difference,
  // because a ripple borrow across all 23 bits is too slow at the slow corner.
  function automatic logic [ROOM_W-1:0] room(input logic [ROOM_W-1:0] left,
                                             input logic [ROOM_W-1:0] right);
    logic [ROOM_LOW_W:0] low;
    logic [ROOM_HIGH_W-1:0] high_plain;
    logic [ROOM_HIGH_W-1:0] high_borrow;
    low = {1'b0, left[ROOM_LOW_W-1:0]} - {1'b0, right[ROOM_LOW_W-1:0]};
    high_plain = left[ROOM_W-1:ROOM_LOW_W] + ~right[ROOM_W-1:ROOM_LOW_W] + 1'b1;
    high_borrow = left[ROOM_W-1:ROOM_LOW_W] + ~right[ROOM_W-1:ROOM_LOW_W];
    return {low[ROOM_LOW_W] ? high_borrow : high_plain, low[ROOM_LOW_W-1:0]};
  endfunction

  // Clamp the trim to the limit and form the set point. The low 8 bits of
  // the shifted trim are 0, so only the kept bits are subtracted.
  assign trim_over = |product_q[PRODUCT_W-1:KEPT_W];
  assign trim_room = room(
      {1'b0, snap_pkg_limit[BUDGET_W-1:TRIM_SHIFT]}, {1'b0, product_q[KEPT_W-1:0]}
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trim_due_q <= '0;
    end else if (!loop_en) begin
      trim_due_q <= '0;
    end else begin
      trim_due_q <= {trim_due_q[TRIM_DELAY-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkg_trim_q <= '0;
      pkg_setpoint_q <= '0;
    end else if (!loop_en) begin
      pkg_trim_q <= '0;
      pkg_setpoint_q <= '0;
    end else if (trim_due_q[TRIM_DELAY-1]) begin
      if (trim_over || trim_room[ROOM_W-1]) begin
        pkg_trim_q <= snap_pkg_limit;
        pkg_setpoint_q <= '0;
      end else begin
        pkg_trim_q <= {product_q[KEPT_W-1:0], TRIM_SHIFT'(0)};
        pkg_setpoint_q <= {trim_room[KEPT_W-1:0], snap_pkg_limit[TRIM_SHIFT-1:0]};
      end
    end
  end

  // Issue one scope per cycle after the start, the package last, so that
  // its trimmed set point is ready when it enters the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      issue_q <= '0;
    end else if (!loop_en) begin
      busy_q  <= 1'b0;
      issue_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      issue_q <= FIRST_SCOPE;
    end else if (busy_q) begin
      busy_q  <= issue_q != PKG_SCOPE;
      issue_q <= (issue_q == LAST_SCOPE) ? PKG_SCOPE : issue_q + 1'b1;
    end
  end

  // Select the issued scope's operands
  assign is_rail  = (issue_q >= SCOPE_W'(RAIL_BASE)) && (issue_q < SCOPE_W'(CORE_BASE));
  assign is_core  = issue_q >= SCOPE_W'(CORE_BASE);
  assign rail_idx = RAIL_IDX_W'(issue_q - SCOPE_W'(RAIL_BASE));
  assign core_idx = CORE_IDX_W'(issue_q - SCOPE_W'(CORE_BASE));

  always_comb begin
    op_thermal = 1'b0;
    op_limit = pkg_setpoint_q;
    op_meas = snap_pkg_meas;
    op_delta = snap_pkg_delta;
    op_kp = snap_kp_pkg;
    op_ki = snap_ki_pkg;
    op_max = snap_pkg_max;
    op_block_up = snap_pkg_saturated;
    op_moves = snap_pkg_moves_used;
    op_block_down = snap_pkg_floored;
    op_clamp = snap_pkg_saturated;
    op_priced = snap_pkg_priced;
    if (is_rail) begin
      op_limit = BUDGET_W'(snap_rail_limit[rail_idx]);
      op_meas = BUDGET_W'(snap_rail_meas[rail_idx]);
      op_delta = snap_rail_delta[rail_idx];
      op_kp = snap_kp_rail;
      op_ki = snap_ki_rail;
      op_max = snap_rail_max;
      op_block_up = snap_rail_saturated[rail_idx];
      op_block_down = snap_rail_floored[rail_idx];
      op_clamp = snap_rail_saturated[rail_idx];
      op_priced = snap_rail_priced[rail_idx];
      op_moves = snap_rail_moves_used[rail_idx];
    end else if (is_core) begin
      op_thermal = 1'b1;
      op_limit = BUDGET_W'(snap_therm_limit);
      op_meas = BUDGET_W'(snap_temp[core_idx]);
      op_delta = '0;
      op_kp = snap_kp_therm;
      op_ki = snap_ki_therm;
      op_max = BUDGET_W'(snap_core_max);
      op_block_up = snap_core_saturated[core_idx];
      op_block_down = snap_core_floored[core_idx];
      op_clamp = snap_core_saturated[core_idx];
      op_priced = BUDGET_W'(snap_core_priced[core_idx]);
      op_moves = snap_core_moves_used[core_idx];
    end

    // Start the first period from max with no saturation history
    if (fresh_q) begin
      op_integ = op_max;
    end else begin
      op_integ = integ_view[issue_q];
      op_block_up = op_block_up || high_view[issue_q];
      op_block_down = op_block_down || low_view[issue_q];
    end
  end

  // PI pipeline
  msk_cap_pi #(
      .SCOPE_W(SCOPE_W)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .flush(!loop_en),
      .in_valid(busy_q),
      .in_scope(issue_q),
      .in_thermal(op_thermal),
      .in_limit(op_limit),
      .in_meas(op_meas),
      .in_delta(op_delta),
      .in_kp(op_kp),
      .in_ki(op_ki),
      .in_max(op_max),
      .in_integ(op_integ),
      .in_block_up(op_block_up),
      .in_block_down(op_block_down),
      .in_clamp(op_clamp),
      .in_priced(op_priced),
      .in_moves(op_moves),
      .in_package(!is_rail && !is_core),
      .integ_valid(integ_valid),
      .integ_scope(integ_scope),
      .integ_value(integ_value),
      .out_valid(out_valid),
      .out_scope(out_scope),
      .out_value(out_value),
      .out_high(out_high),
      .out_low(out_low)
  );

  // Store integrators
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integ_q <= '0;
    end else if (integ_valid) begin
      integ_q[integ_scope] <= integ_value;
    end
  end

  // Store results and saturation history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkg_grant_q <= '0;
      rail_budget_q <= '0;
      thermal_budget_q <= '0;
      high_q <= '0;
      low_q <= '0;
    end else if (out_valid) begin
      high_q[out_scope] <= out_high;
      low_q[out_scope]  <= out_low;
      if (out_scope == '0) begin
        pkg_grant_q <= out_value;
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (out_scope == SCOPE_W'(RAIL_BASE + r)) begin
          rail_budget_q[r] <= out_value;
        end
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (out_scope == SCOPE_W'(CORE_BASE + c)) begin
          thermal_budget_q[c] <= POWER_W'(out_value);
        end
      end
    end
  end

  // Flag the period's results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= loop_en && out_valid && (out_scope == PKG_SCOPE);
    end
  end

  // Mark the first period after enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else if (!loop_en) begin
      fresh_q <= 1'b1;
    end else if (valid_q) begin
      fresh_q <= 1'b0;
    end
  end

  assign budget.valid = valid_q && loop_en;
  assign budget.pkg_grant = pkg_grant_q;
  assign budget.rail_budget = rail_budget_q;
  assign budget.thermal_budget = thermal_budget_q;
  assign status.period_tick = start;

  // Expose the latched predictor terms at the width the allocator sent them
  assign budget.pkg_used_delta = snap_pkg_delta;
  assign budget.pkg_trim = pkg_trim_q;
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      budget.rail_used_delta[r] = snap_rail_delta[r][RAIL_CURRENT_W:0];
    end
  end

endmodule
