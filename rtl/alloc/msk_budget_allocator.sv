// Budget allocator, equal-share policy

module msk_budget_allocator
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    msk_cfg_if.alloc cfg,
    msk_est_if.consumer est,
    msk_temp_if.consumer temp,
    msk_budget_if.allocator budget,
    msk_opstate_if.consumer opstate,
    msk_cap_if.consumer thermal_cap,
    msk_cap_if.consumer droop_cap,
    msk_cap_if.consumer idle_cap,
    msk_idle_if.consumer idle,
    msk_target_if.allocator target,
    msk_status_if.alloc status
);

  // Sizes
  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned GROUP_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;
  localparam int unsigned PRICERS = 3;
  localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3;
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned PKG_SUM_W = POWER_W + CORE_W;

  // Schedule
  localparam int unsigned PRICE_LATENCY = 8;
  localparam int unsigned SUM_LATENCY = CORE_W;
  localparam int unsigned FILL_LATENCY = 4 + LOCAL_W + CORE_W;
  localparam int unsigned PASS_LEN = (NUM_RAILS > PRICE_LATENCY) ? NUM_RAILS : PRICE_LATENCY + 1;
  localparam int unsigned DRAIN_LEN = NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned PREP_LEN = NUM_RAILS + 3;
  localparam int unsigned PRED_SUM_LEN = SUM_LATENCY + 6;
  localparam int unsigned SHARE_LEN = SUM_LATENCY + 5;
  localparam int unsigned FILL_LEN = SUM_LATENCY + 3 + FILL_LATENCY;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned FILL_ROUNDS = 2;
  localparam int unsigned ROUND_W = $clog2(FILL_ROUNDS);

  // Sequencer states
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP,
    ST_PRED,
    ST_PRED_SUM,
    ST_START,
    ST_FLOOR,
    ST_SHARE,
    ST_OWN_COARSE,
    ST_OWN_FINE,
    ST_VOLT,
    ST_RAIL_COARSE,
    ST_RAIL_FINE,
    ST_FINAL,
    ST_FILL,
    ST_APPLY,
    ST_OUT
  } state_e;

  // Pass kinds carried with each price
  typedef enum logic [2:0] {
    PASS_FLOOR,
    PASS_OWN_COARSE,
    PASS_OWN_FINE,
    PASS_RAIL_COARSE,
    PASS_RAIL_FINE,
    PASS_FINAL,
    PASS_PRED
  } pass_e;

  localparam int unsigned TAG_W = 3 + GROUP_W;

  state_e state;
  logic [STEP_W-1:0] step;
  logic prep_pending;
  logic alloc_pending;
  logic pred_pending;
  logic [CORE_W-1:0] rot;
  logic [ROUND_W-1:0] fill_round;

  // Mirrors of interface strobes for the bound checker
  logic grant_valid;
  logic alloc_busy;
  logic pred_strobe;
  logic fill_valid;
  assign grant_valid = budget.valid;
  assign pred_strobe = budget.pred_valid;
  assign alloc_busy  = alloc_pending || !(state inside {ST_IDLE, ST_PREP, ST_PRED, ST_PRED_SUM});
  assign fill_valid  = (state == ST_APPLY) || ((state == ST_OUT) && (step == '0));

  // Tables latched for each commit
  activity_t act_unit[NUM_CORES];
  freq_t [NUM_LEVELS-1:0] freq_l;
  leak_t [LEAK_ENTRIES-1:0] leak_l;
  scale_t [NUM_LEVELS-1:0] vscale_l;
  logic [VOFF_W-1:0] voffset_l[NUM_LEVELS];

  // Inputs latched with the capping result
  budget_t grant_l;
  budget_t rail_budget_l[NUM_RAILS];
  power_t thermal_l[NUM_CORES];
  temp_t temp_l[NUM_CORES];
  level_t ceil_l[NUM_CORES];
  level_t floor_l[NUM_CORES];
  level_t fault_l[NUM_CORES];

  // Window and committed levels for the predictor
  level_t lvl_window[NUM_CORES];
  level_t lvl_commit[NUM_CORES];
  level_t kwindow[NUM_RAILS];
  level_t kcommit[NUM_RAILS];

  // Working state
  level_t kfloor[NUM_RAILS];
  level_t krail[NUM_RAILS];
  logic [NUM_CORES-1:0] active;
  level_t lo[NUM_CORES];
  power_t floor_price[NUM_CORES];
  power_t price[NUM_CORES];
  power_t price_up[NUM_CORES];
  power_t price_volt[NUM_CORES];
  power_t start_price[NUM_CORES];
  power_t core_budget[NUM_CORES];
  limit_e binding[NUM_CORES];
  power_t pred_window[NUM_CORES];
  power_t pred_commit[NUM_CORES];
  logic [NUM_CORES-1:0] fill_accept;
  logic [NUM_CORES-1:0] fill_lift;
  logic [NUM_RAILS-1:0] fill_lifted;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic guard_out_valid;
  logic [STEP_W-1:0] state_len;

  always_comb begin
    unique case (state)
      ST_PREP: state_len = STEP_W'(PREP_LEN);
      ST_PRED: state_len = STEP_W'(DRAIN_LEN);
      ST_PRED_SUM: state_len = STEP_W'(PRED_SUM_LEN);
      ST_START: state_len = STEP_W'(1);
      ST_FLOOR: state_len = STEP_W'(DRAIN_LEN);
      ST_SHARE: state_len = STEP_W'(SHARE_LEN);
      ST_OWN_COARSE: state_len = STEP_W'(PASS_LEN);
      ST_OWN_FINE: state_len = STEP_W'(DRAIN_LEN);
      ST_VOLT: state_len = STEP_W'(1);
      ST_RAIL_COARSE: state_len = STEP_W'(PASS_LEN);
      ST_RAIL_FINE: state_len = STEP_W'(DRAIN_LEN);
      ST_FINAL: state_len = STEP_W'(DRAIN_LEN);
      ST_FILL: state_len = STEP_W'(FILL_LEN);
      ST_APPLY: state_len = STEP_W'(1);
      default: state_len = '1;
    endcase
  end

  logic step_last;
  assign step_last = (step == state_len - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= '0;
      prep_pending <= 1'b0;
      alloc_pending <= 1'b0;
      pred_pending <= 1'b0;
      rot <= '0;
      fill_round <= '0;
    end else begin
      if (est.window_done) prep_pending <= 1'b1;
      if (budget.valid) alloc_pending <= 1'b1;
      step <= step + 1'b1;

      unique case (state)
        ST_IDLE: begin
          step <= '0;
          if (prep_pending) begin
            prep_pending <= est.window_done;
            state <= ST_PREP;
          end else if (alloc_pending) begin
            alloc_pending <= budget.valid;
            state <= ST_START;
          end else if (pred_pending) begin
            pred_pending <= 1'b0;
            state <= ST_PRED;
          end
        end
        ST_PREP:
        if (step_last) begin
          pred_pending <= 1'b1;
          state <= ST_IDLE;
        end
        // A capping result stops the predictor, which runs again after the allocation
        ST_PRED, ST_PRED_SUM: begin
          if (alloc_pending || budget.valid) begin
            pred_pending <= 1'b1;
            state <= ST_IDLE;
          end else if (step_last) begin
            state <= (state == ST_PRED) ? ST_PRED_SUM : ST_IDLE;
          end
        end
        ST_START: begin
          fill_round <= '0;
          if (step_last) state <= ST_FLOOR;
        end
        ST_FLOOR: if (step_last) state <= ST_SHARE;
        ST_SHARE: if (step_last) state <= ST_OWN_COARSE;
        ST_OWN_COARSE: if (step_last) state <= ST_OWN_FINE;
        ST_OWN_FINE: if (step_last) state <= ST_VOLT;
        ST_VOLT: if (step_last) state <= ST_RAIL_COARSE;
        ST_RAIL_COARSE: if (step_last) state <= ST_RAIL_FINE;
        ST_RAIL_FINE: if (step_last) state <= ST_FINAL;
        ST_FINAL: if (step_last) state <= ST_FILL;
        ST_FILL:
        if (step_last) state <= (fill_round == ROUND_W'(FILL_ROUNDS - 1)) ? ST_OUT : ST_APPLY;
        ST_APPLY: begin
          fill_round <= fill_round + 1'b1;
          state <= ST_FINAL;
        end
        ST_OUT:
        if (guard_out_valid) begin
          rot   <= rot + 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase

      if (state != ST_IDLE && step_last) step <= '0;
      if (state inside {ST_PRED, ST_PRED_SUM} && (alloc_pending || budget.valid)) step <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit work and capping result latch
  // ---------------------------------------------------------------------------

  logic prep_issue;
  logic prep_load;
  logic [GROUP_W-1:0] prep_group;
  assign prep_issue = (state == ST_PREP) && (step < STEP_W'(NUM_RAILS));
  assign prep_load  = state == ST_PREP;
  assign prep_group = GROUP_W'(step);

  msk_alloc_inputs #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_inputs (
      .clk(clk),
      .rst_n(rst_n),
      .prep_issue(prep_issue),
      .prep_load(prep_load),
      .prep_group(prep_group),
      .cfg(cfg),
      .est(est),
      .temp(temp),
      .budget(budget),
      .opstate(opstate),
      .thermal_cap(thermal_cap),
      .droop_cap(droop_cap),
      .idle_cap(idle_cap),
      .act_unit(act_unit),
      .freq_l(freq_l),
      .leak_l(leak_l),
      .vscale_l(vscale_l),
      .voffset_l(voffset_l),
      .grant_l(grant_l),
      .rail_budget_l(rail_budget_l),
      .thermal_l(thermal_l),
      .temp_l(temp_l),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .fault_l(fault_l),
      .lvl_window(lvl_window),
      .lvl_commit(lvl_commit),
      .kwindow(kwindow),
      .kcommit(kcommit)
  );

  // ---------------------------------------------------------------------------
  // Price lanes: one rail's cores per cycle, three candidates per core
  // ---------------------------------------------------------------------------

  logic pass_issue;
  pass_e pass_kind;
  logic [GROUP_W-1:0] pass_group;

  always_comb begin
    pass_issue = 1'b0;
    pass_kind  = PASS_FLOOR;
    unique case (state)
      ST_PRED: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_PRED;
      end
      ST_FLOOR: pass_issue = 1'b1;
      ST_OWN_COARSE: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_OWN_COARSE;
      end
      ST_OWN_FINE: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_OWN_FINE;
      end
      ST_RAIL_COARSE: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_RAIL_COARSE;
      end
      ST_RAIL_FINE: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_RAIL_FINE;
      end
      ST_FINAL: begin
        pass_issue = 1'b1;
        pass_kind  = PASS_FINAL;
      end
      default:  ;
    endcase
    if (step >= STEP_W'(NUM_RAILS)) pass_issue = 1'b0;
    pass_group = GROUP_W'(step);
  end

  // Candidate level of a search step, clipped to the table
  function automatic logic [LEVEL_W:0] candidate(level_t base, pass_e kind, int unsigned idx);
    automatic int unsigned stride;
    stride = (kind == PASS_OWN_COARSE || kind == PASS_RAIL_COARSE) ? 4 : 1;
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
    for (genvar k = 0; k < PRICERS; k++) begin : g_pricer
      level_t in_level;
      level_t in_vlevel;
      logic [CORE_W-1:0] core;
      logic [GROUP_W-1:0] rail;

      always_comb begin
        core = CORE_W'(int'(pass_group) * PER_RAIL + j);
        rail = pass_group;
        in_level = '0;
        in_vlevel = '0;
        unique case (pass_kind)
          PASS_FLOOR: begin
            in_level  = floor_l[core];
            in_vlevel = kfloor[rail];
          end
          PASS_OWN_COARSE, PASS_OWN_FINE: begin
            in_level  = clip_level(candidate(lo[core], pass_kind, k));
            in_vlevel = max_level(in_level, kfloor[rail]);
          end
          PASS_RAIL_COARSE, PASS_RAIL_FINE: begin
            in_level  = clip_level(candidate(lo[core], pass_kind, k));
            in_vlevel = krail[rail];
          end
          // Price the level, the level above and the next rail voltage
          PASS_FINAL: begin
            in_level  = (k == 1) ? clip_level((LEVEL_W + 1)'(lo[core]) + 1'b1) : lo[core];
            in_vlevel = krail[rail];
            if (k == 1) in_vlevel = max_level(in_level, krail[rail]);
            if (k == 2) in_vlevel = clip_level((LEVEL_W + 1)'(krail[rail]) + 1'b1);
          end
          PASS_PRED: begin
            in_level  = (k == 0) ? lvl_window[core] : lvl_commit[core];
            in_vlevel = (k == 0) ? kwindow[rail] : kcommit[rail];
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
    if (state == ST_START || state == ST_VOLT) begin
      for (int c = 0; c < NUM_CORES; c++) lo[c] <= floor_l[c];
    end else if (state == ST_APPLY) begin
      for (int c = 0; c < NUM_CORES; c++) lo[c] <= lo[c] + level_t'(fill_accept[c]);
    end else if (price_valid[0][0]) begin
      for (int j = 0; j < PER_RAIL; j++) begin
        automatic logic [CORE_W-1:0] c = CORE_W'(int'(back_group) * PER_RAIL + j);
        automatic logic [GROUP_W-1:0] r = back_group;
        automatic level_t hi = ceil_l[c];
        automatic level_t next = lo[c];
        if (back_kind == PASS_RAIL_COARSE || back_kind == PASS_RAIL_FINE) begin
          hi = min_level(ceil_l[c], krail[r]);
        end
        for (int k = 0; k < PRICERS; k++) begin
          automatic logic [LEVEL_W:0] cand = candidate(lo[c], back_kind, k);
          if (cand <= (LEVEL_W + 1)'(hi) && price_out[j][k] <= core_budget[c]) begin
            next = cand[LEVEL_W-1:0];
          end
        end
        unique case (back_kind)
          PASS_FLOOR: floor_price[c] <= price_out[j][0];
          PASS_OWN_COARSE, PASS_OWN_FINE, PASS_RAIL_COARSE, PASS_RAIL_FINE: lo[c] <= next;
          PASS_FINAL: begin
            price[c] <= price_out[j][0];
            price_up[c] <= price_out[j][1];
            price_volt[c] <= price_out[j][2];
            if (fill_round == '0) start_price[c] <= price_out[j][0];
          end
          PASS_PRED: begin
            pred_window[c] <= price_out[j][0];
            pred_commit[c] <= price_out[j][1];
          end
          default: ;
        endcase
      end
    end
  end

  // Rail voltage floors and planned voltages
  always_ff @(posedge clk) begin
    if (state == ST_START) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic level_t kf = '0;
        for (int j = 0; j < PER_RAIL; j++) begin
          kf = max_level(kf, max_level(floor_l[r*PER_RAIL+j], fault_l[r*PER_RAIL+j]));
        end
        kfloor[r] <= kf;
      end
      for (int c = 0; c < NUM_CORES; c++) active[c] <= ceil_l[c] > floor_l[c];
    end
    if (state == ST_VOLT) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic level_t kr = kfloor[r];
        for (int j = 0; j < PER_RAIL; j++) kr = max_level(kr, lo[r*PER_RAIL+j]);
        krail[r] <= kr;
      end
    end
    if (state == ST_APPLY) begin
      for (int r = 0; r < NUM_RAILS; r++) krail[r] <= krail[r] + level_t'(fill_lifted[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Shared sum tree
  // ---------------------------------------------------------------------------

  power_t sum_in[NUM_CORES];
  logic [RAIL_SUM_W-1:0] sum_rail[NUM_RAILS];
  logic [PKG_SUM_W-1:0] sum_total;
  power_t final_price[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      unique case (state)
        ST_PRED, ST_PRED_SUM: sum_in[c] = pred_window[c];
        ST_FINAL, ST_FILL, ST_APPLY: sum_in[c] = price[c];
        ST_OUT: sum_in[c] = final_price[c];
        default: sum_in[c] = floor_price[c];
      endcase
    end
  end

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_sum (
      .clk(clk),
      .in_value(sum_in),
      .rail_sum(sum_rail),
      .total(sum_total)
  );

  // The commit tree sums the voltage steps during the fill rounds
  logic [RAIL_SUM_W-1:0] commit_rail[NUM_RAILS];
  logic [PKG_SUM_W-1:0] commit_total;
  power_t commit_in[NUM_CORES];
  power_t rise_volt[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      commit_in[c] = (state == ST_FILL) ? rise_volt[c] : pred_commit[c];
    end
  end

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_commit_sum (
      .clk(clk),
      .in_value(commit_in),
      .rail_sum(commit_rail),
      .total(commit_total)
  );

  // ---------------------------------------------------------------------------
  // Equal shares and core budgets
  // ---------------------------------------------------------------------------

  logic pkg_floored_n;
  logic [NUM_RAILS-1:0] rail_floored_n;
  logic [NUM_CORES-1:0] thermal_floored_n;
  logic share_capture;
  assign share_capture = (state == ST_SHARE) && (step == STEP_W'(SUM_LATENCY));

  msk_alloc_limits #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_limits (
      .clk(clk),
      .capture(share_capture),
      .active(active),
      .floor_total(sum_total),
      .floor_rail(sum_rail),
      .floor_price(floor_price),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .thermal(thermal_l),
      .core_budget(core_budget),
      .binding(binding),
      .pkg_floored(pkg_floored_n),
      .rail_floored(rail_floored_n),
      .thermal_floored(thermal_floored_n)
  );

  // ---------------------------------------------------------------------------
  // Fill rounds
  // ---------------------------------------------------------------------------

  logic fill_capture;
  assign fill_capture = (state == ST_FILL) && (step == STEP_W'(SUM_LATENCY + 1));

  msk_alloc_round #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_round (
      .clk(clk),
      .capture(fill_capture),
      .level(lo),
      .ceil_level(ceil_l),
      .rail_level(krail),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .thermal(thermal_l),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .price_total(sum_total),
      .price_rail(sum_rail),
      .step_rail(commit_rail),
      .rot(rot),
      .rise_volt(rise_volt),
      .accept(fill_accept),
      .lift(fill_lift),
      .lifted(fill_lifted)
  );

  // ---------------------------------------------------------------------------
  // Levels, reasons and budgets out
  // ---------------------------------------------------------------------------

  level_t final_level[NUM_CORES];
  power_t proposed[NUM_CORES];
  limit_e final_reason[NUM_CORES];
  logic pkg_sat_n;
  logic [NUM_RAILS-1:0] rail_sat_n;
  logic [NUM_CORES-1:0] thermal_sat_n;
  logic sat_capture;
  assign sat_capture = (state == ST_OUT) && (step == STEP_W'(SUM_LATENCY + 1));

  msk_alloc_flags #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_flags (
      .clk(clk),
      .sat_capture(sat_capture),
      .level(lo),
      .accept(fill_accept),
      .lift(fill_lift),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .start_price(start_price),
      .core_budget(core_budget),
      .binding(binding),
      .ceil_level(ceil_l),
      .floor_level(floor_l),
      .thermal(thermal_l),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .final_total(sum_total),
      .final_rail(sum_rail),
      .final_level(final_level),
      .final_price(final_price),
      .proposed(proposed),
      .final_reason(final_reason),
      .pkg_saturated(pkg_sat_n),
      .rail_saturated(rail_sat_n),
      .thermal_saturated(thermal_sat_n)
  );

  logic guard_in_valid;
  power_t guard_budget[NUM_CORES];
  assign guard_in_valid = (state == ST_OUT) && (step == STEP_W'(3));

  msk_alloc_guard #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(guard_in_valid),
      .in_proposed(proposed),
      .in_thermal(thermal_l),
      .in_grant(grant_l),
      .in_rail_budget(rail_budget_l),
      .out_valid(guard_out_valid),
      .out_budget(guard_budget)
  );

  // Publish the targets and flags
  logic   tgt_valid;
  level_t tgt_level [NUM_CORES];
  power_t tgt_budget[NUM_CORES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgt_valid <= 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        tgt_level[c] <= '0;
        tgt_budget[c] <= '0;
        target.reason[c] <= LIMIT_NONE;
      end
      budget.pkg_floored <= 1'b0;
      budget.rail_floored <= '0;
      budget.thermal_floored <= '0;
      budget.pkg_saturated <= 1'b0;
      budget.rail_saturated <= '0;
      budget.thermal_saturated <= '0;
    end else begin
      tgt_valid <= (state == ST_OUT) && guard_out_valid;
      if ((state == ST_OUT) && guard_out_valid) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          tgt_level[c] <= final_level[c];
          tgt_budget[c] <= guard_budget[c];
          target.reason[c] <= final_reason[c];
        end
        budget.pkg_floored <= pkg_floored_n;
        budget.rail_floored <= rail_floored_n;
        budget.thermal_floored <= thermal_floored_n;
        budget.pkg_saturated <= pkg_sat_n;
        budget.rail_saturated <= rail_sat_n;
        budget.thermal_saturated <= thermal_sat_n;
      end
    end
  end

  assign target.valid = tgt_valid;
  assign status.targets_valid = tgt_valid;
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      target.level[c]  = tgt_level[c];
      target.budget[c] = tgt_budget[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Predictor
  // ---------------------------------------------------------------------------

  logic pred_capture;
  logic pred_publish;
  assign pred_capture = (state == ST_PRED_SUM) && (step == STEP_W'(SUM_LATENCY));
  assign pred_publish = (state == ST_PRED_SUM) && step_last && !(alloc_pending || budget.valid);

  msk_alloc_predictor #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_predictor (
      .clk(clk),
      .rst_n(rst_n),
      .capture(pred_capture),
      .publish(pred_publish),
      .window_total(sum_total),
      .window_rail(sum_rail),
      .commit_total(commit_total),
      .commit_rail(commit_rail),
      .rail_recip(est.rail_recip),
      .pred_valid(budget.pred_valid),
      .pkg_pred_delta(budget.pkg_pred_delta),
      .rail_pred_delta(budget.rail_pred_delta)
  );

endmodule
