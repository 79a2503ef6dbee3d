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
  localparam int unsigned ACTIVE_W = CORE_W + 1;
  localparam int unsigned PRICERS = 3;
  localparam int unsigned VOFF_W = LEAK_VFRAC_W + 3;
  localparam int unsigned SLACK_W = BUDGET_W + 1;
  localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W;
  localparam int unsigned PKG_SUM_W = POWER_W + CORE_W;
  localparam int unsigned RECIP_W17 = 18;
  localparam int unsigned SHARE_SHIFT = 17;

  // Schedule
  localparam int unsigned PRICE_LATENCY = 8;
  localparam int unsigned SUM_LATENCY = CORE_W;
  localparam int unsigned FILL_LATENCY = 4 + LOCAL_W + CORE_W;
  localparam int unsigned PASS_LEN = (NUM_RAILS > PRICE_LATENCY) ? NUM_RAILS : PRICE_LATENCY + 1;
  localparam int unsigned DRAIN_LEN = NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned PREP_LEN = NUM_RAILS + 3;
  localparam int unsigned PRED_SUM_LEN = SUM_LATENCY + 6;
  localparam int unsigned SHARE_LEN = SUM_LATENCY + 5;
  localparam int unsigned FILL_LEN = SUM_LATENCY + 1 + FILL_LATENCY;
  localparam int unsigned STEP_W = 8;

  // Reciprocals of the active-core count, rounded down
  typedef logic [RECIP_W17-1:0] recip17_t;

  function automatic recip17_t recip_entry(int unsigned n);
    return (n == 0) ? '0 : recip17_t'((1 << SHARE_SHIFT) / n);
  endfunction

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

  // Mirrors of interface strobes for the bound checker
  logic grant_valid;
  logic alloc_busy;
  logic pred_strobe;
  assign grant_valid = budget.valid;
  assign pred_strobe = budget.pred_valid;
  assign alloc_busy  = alloc_pending || !(state inside {ST_IDLE, ST_PREP, ST_PRED, ST_PRED_SUM});

  // Tables latched for each commit
  activity_t act_unit[NUM_CORES];
  freq_t [NUM_LEVELS-1:0] freq_l;
  leak_t [LEAK_ENTRIES-1:0] leak_l;
  vrail_t vrail_l[NUM_LEVELS];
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

  // Working state
  level_t kfloor[NUM_RAILS];
  level_t krail[NUM_RAILS];
  logic [NUM_CORES-1:0] active;
  level_t lo[NUM_CORES];
  power_t floor_price[NUM_CORES];
  power_t price[NUM_CORES];
  power_t price_up[NUM_CORES];
  power_t core_budget[NUM_CORES];
  limit_e binding[NUM_CORES];
  power_t pred_window[NUM_CORES];
  power_t pred_commit[NUM_CORES];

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
        ST_PRED: if (step_last) state <= ST_PRED_SUM;
        ST_PRED_SUM: if (step_last) state <= ST_IDLE;
        ST_START: if (step_last) state <= ST_FLOOR;
        ST_FLOOR: if (step_last) state <= ST_SHARE;
        ST_SHARE: if (step_last) state <= ST_OWN_COARSE;
        ST_OWN_COARSE: if (step_last) state <= ST_OWN_FINE;
        ST_OWN_FINE: if (step_last) state <= ST_VOLT;
        ST_VOLT: if (step_last) state <= ST_RAIL_COARSE;
        ST_RAIL_COARSE: if (step_last) state <= ST_RAIL_FINE;
        ST_RAIL_FINE: if (step_last) state <= ST_FINAL;
        ST_FINAL: if (step_last) state <= ST_FILL;
        ST_FILL: if (step_last) state <= ST_OUT;
        ST_OUT:
        if (guard_out_valid) begin
          rot   <= rot + 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase

      if (state != ST_IDLE && step_last) step <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit work: activity per unit frequency and voltage tables
  // ---------------------------------------------------------------------------

  logic prep_issue;
  logic [GROUP_W-1:0] prep_group;
  assign prep_issue = (state == ST_PREP) && (step < STEP_W'(NUM_RAILS));
  assign prep_group = GROUP_W'(step);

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
    end else if (state == ST_PREP) begin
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

  // ---------------------------------------------------------------------------
  // Capping result latch
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Predictor levels, refreshed every cycle
  // ---------------------------------------------------------------------------

  level_t lvl_window[NUM_CORES];
  level_t lvl_commit[NUM_CORES];
  level_t kwindow[NUM_RAILS];
  level_t kcommit[NUM_RAILS];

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
          PASS_FINAL: begin
            in_level  = (k == 0) ? lo[core] : clip_level((LEVEL_W + 1)'(lo[core]) + 1'b1);
            in_vlevel = krail[rail];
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
        ST_FINAL, ST_FILL: sum_in[c] = price[c];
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

  logic [RAIL_SUM_W-1:0] commit_rail  [NUM_RAILS];
  logic [ PKG_SUM_W-1:0] commit_total;

  msk_alloc_railsum #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .IN_W(POWER_W)
  ) u_commit_sum (
      .clk(clk),
      .in_value(pred_commit),
      .rail_sum(commit_rail),
      .total(commit_total)
  );

  // ---------------------------------------------------------------------------
  // Equal shares and core budgets
  // ---------------------------------------------------------------------------

  logic [ACTIVE_W-1:0] active_count;
  logic [LOCAL_W:0] rail_active_count[NUM_RAILS];

  always_ff @(posedge clk) begin
    automatic logic [ACTIVE_W-1:0] total = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [LOCAL_W:0] count = '0;
      for (int j = 0; j < PER_RAIL; j++) count = count + (LOCAL_W + 1)'(active[r*PER_RAIL+j]);
      rail_active_count[r] <= count;
    end
    for (int r = 0; r < NUM_RAILS; r++) total = total + ACTIVE_W'(rail_active_count[r]);
    active_count <= total;
  end

  logic pkg_floored_n;
  logic [NUM_RAILS-1:0] rail_floored_n;
  logic [NUM_CORES-1:0] thermal_floored_n;
  budget_t pkg_rem;
  budget_t rail_rem[NUM_RAILS];
  recip17_t pkg_recip;
  recip17_t rail_recip17[NUM_RAILS];

  logic share_capture;
  assign share_capture = (state == ST_SHARE) && (step == STEP_W'(SUM_LATENCY));

  // Remainders above the floor prices
  always_ff @(posedge clk) begin
    if (share_capture) begin
      pkg_floored_n <= BUDGET_W'(sum_total) > grant_l;
      pkg_rem <= grant_l - BUDGET_W'(sum_total);
      pkg_recip <= recip_entry(int'(active_count));
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_floored_n[r] <= BUDGET_W'(sum_rail[r]) > rail_budget_l[r];
        rail_rem[r] <= rail_budget_l[r] - BUDGET_W'(sum_rail[r]);
        rail_recip17[r] <= recip_entry(int'(rail_active_count[r]));
      end
      for (int c = 0; c < NUM_CORES; c++) thermal_floored_n[c] <= floor_price[c] > thermal_l[c];
    end
  end

  // Shares, split into partial products
  localparam int unsigned HALF_B = BUDGET_W / 2;
  logic [HALF_B+RECIP_W17-1:0] pkg_part_hi, pkg_part_lo;
  logic [HALF_B+RECIP_W17-1:0] rail_part_hi[NUM_RAILS];
  logic [HALF_B+RECIP_W17-1:0] rail_part_lo[NUM_RAILS];
  budget_t pkg_share;
  budget_t rail_share[NUM_RAILS];

  function automatic budget_t share_of(logic [HALF_B+RECIP_W17-1:0] hi,
                                       logic [HALF_B+RECIP_W17-1:0] lo_part);
    automatic logic [BUDGET_W+RECIP_W17-1:0] full;
    full = {hi, {HALF_B{1'b0}}} + (BUDGET_W + RECIP_W17)'(lo_part);
    return BUDGET_W'(full >> SHARE_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    pkg_part_hi <= pkg_rem[BUDGET_W-1:HALF_B] * pkg_recip;
    pkg_part_lo <= pkg_rem[HALF_B-1:0] * pkg_recip;
    pkg_share   <= share_of(pkg_part_hi, pkg_part_lo);
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_part_hi[r] <= rail_rem[r][BUDGET_W-1:HALF_B] * rail_recip17[r];
      rail_part_lo[r] <= rail_rem[r][HALF_B-1:0] * rail_recip17[r];
      rail_share[r]   <= share_of(rail_part_hi[r], rail_part_lo[r]);
    end
  end

  // Package and rail limits, then the tightest
  power_t limit_pkg [NUM_CORES];
  power_t limit_rail[NUM_CORES];

  function automatic power_t sat_power(logic [BUDGET_W:0] value);
    return (value > (BUDGET_W + 1)'({POWER_W{1'b1}})) ? {POWER_W{1'b1}} : value[POWER_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic budget_t pkg_slice = grant_l >> CORE_W;
      automatic budget_t rail_slice = rail_budget_l[c/PER_RAIL] >> LOCAL_W;
      automatic budget_t fp = BUDGET_W'(floor_price[c]);
      if (pkg_floored_n) begin
        limit_pkg[c] <= sat_power((BUDGET_W + 1)'((pkg_slice < fp) ? pkg_slice : fp));
      end else begin
        limit_pkg[c] <=
            sat_power((BUDGET_W + 1)'(fp) + (BUDGET_W + 1)'(active[c] ? pkg_share : '0));
      end
      if (rail_floored_n[c/PER_RAIL]) begin
        limit_rail[c] <= sat_power((BUDGET_W + 1)'((rail_slice < fp) ? rail_slice : fp));
      end else begin
        limit_rail[c] <= sat_power((BUDGET_W + 1)'(fp) +
                                   (BUDGET_W + 1)'(active[c] ? rail_share[c/PER_RAIL] : '0));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic logic t_le_r = thermal_l[c] <= limit_rail[c];
      automatic logic t_le_p = thermal_l[c] <= limit_pkg[c];
      automatic logic r_le_p = limit_rail[c] <= limit_pkg[c];
      if (t_le_r && t_le_p) begin
        core_budget[c] <= thermal_l[c];
        binding[c] <= LIMIT_THERMAL;
      end else if (r_le_p) begin
        core_budget[c] <= limit_rail[c];
        binding[c] <= LIMIT_RAIL;
      end else begin
        core_budget[c] <= limit_pkg[c];
        binding[c] <= LIMIT_PACKAGE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill pass
  // ---------------------------------------------------------------------------

  logic [NUM_CORES-1:0] fill_eligible;
  power_t fill_delta[NUM_CORES];
  logic signed [SLACK_W-1:0] rail_slack[NUM_RAILS];
  logic signed [SLACK_W-1:0] pkg_slack;
  logic [NUM_CORES-1:0] fill_accept;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic level_t top = min_level(ceil_l[c], krail[c/PER_RAIL]);
      fill_eligible[c] <= (lo[c] < top) && (price_up[c] <= thermal_l[c]);
      fill_delta[c] <= (price_up[c] > price[c]) ? price_up[c] - price[c] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_FILL && step == STEP_W'(SUM_LATENCY)) begin
      pkg_slack <= $signed({1'b0, grant_l}) - $signed(SLACK_W'(sum_total));
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_slack[r] <= $signed({1'b0, rail_budget_l[r]}) - $signed(SLACK_W'(sum_rail[r]));
      end
    end
  end

  msk_alloc_fill #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_fill (
      .clk(clk),
      .in_eligible(fill_eligible),
      .in_delta(fill_delta),
      .in_rail_slack(rail_slack),
      .in_pkg_slack(pkg_slack),
      .in_rot(rot),
      .accept(fill_accept)
  );

  // ---------------------------------------------------------------------------
  // Levels, reasons and budgets out
  // ---------------------------------------------------------------------------

  level_t final_level[NUM_CORES];
  power_t raised_budget[NUM_CORES];
  power_t proposed[NUM_CORES];
  limit_e final_reason[NUM_CORES];
  logic [NUM_CORES-1:0] at_ceiling;
  logic [NUM_CORES-1:0] thermal_sat_n;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      final_level[c] <= lo[c] + level_t'(fill_accept[c]);
      final_price[c] <= fill_accept[c] ? price_up[c] : price[c];
      raised_budget[c] <= sat_power(
          (BUDGET_W + 1)'(core_budget[c]) + (BUDGET_W + 1)'(fill_accept[c] ? fill_delta[c] : '0)
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      proposed[c] <= (final_price[c] < raised_budget[c]) ? final_price[c] : raised_budget[c];
      at_ceiling[c] <= final_level[c] == ceil_l[c];
      thermal_sat_n[c] <= (final_level[c] == ceil_l[c]) && (final_price[c] <= thermal_l[c]);
      if (final_level[c] == ceil_l[c]) begin
        final_reason[c] <= LIMIT_NONE;
      end else if (final_level[c] == floor_l[c] && final_price[c] > core_budget[c]) begin
        final_reason[c] <= LIMIT_FLOOR;
      end else begin
        final_reason[c] <= binding[c];
      end
    end
  end

  // Saturation against the final prices
  logic pkg_sat_n;
  logic [NUM_RAILS-1:0] rail_sat_n;

  always_ff @(posedge clk) begin
    if (state == ST_OUT && step == STEP_W'(SUM_LATENCY + 1)) begin
      pkg_sat_n <= (&at_ceiling) && (BUDGET_W'(sum_total) <= grant_l);
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_sat_n[r] <= (&at_ceiling[r*PER_RAIL+:PER_RAIL]) &&
            (BUDGET_W'(sum_rail[r]) <= rail_budget_l[r]);
      end
    end
  end

  logic guard_in_valid;
  power_t guard_budget[NUM_CORES];
  assign guard_in_valid = (state == ST_OUT) && (step == STEP_W'(2));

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

  // Targets and flags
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
  // Predictor sums and conversion to current
  // ---------------------------------------------------------------------------

  localparam int unsigned MAG_W = RAIL_SUM_W;
  localparam int unsigned MAG_HI = MAG_W - MAG_W / 2;
  localparam int unsigned MAG_LO = MAG_W / 2;
  localparam int unsigned REC_HI = RECIP_W - RECIP_W / 2;
  localparam int unsigned REC_LO = RECIP_W / 2;

  logic signed [PKG_POWER_W:0] pkg_delta;
  logic signed [ RAIL_SUM_W:0] rail_delta[NUM_RAILS];
  logic [NUM_RAILS-1:0] rail_negative, rail_negative2, rail_negative3;
  logic [MAG_W-1:0] rail_mag[NUM_RAILS];
  logic [MAG_HI+REC_HI-1:0] part_hh[NUM_RAILS];
  logic [MAG_HI+REC_LO-1:0] part_hl[NUM_RAILS];
  logic [MAG_LO+REC_HI-1:0] part_lh[NUM_RAILS];
  logic [MAG_LO+REC_LO-1:0] part_ll[NUM_RAILS];
  logic [RAIL_CURRENT_W-1:0] rail_amps[NUM_RAILS];

  always_ff @(posedge clk) begin
    if (state == ST_PRED_SUM && step == STEP_W'(SUM_LATENCY)) begin
      pkg_delta <= $signed(
          {1'b0, PKG_POWER_W'(commit_total)}
      ) - $signed(
          {1'b0, PKG_POWER_W'(sum_total)}
      );
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_delta[r] <= $signed({1'b0, commit_rail[r]}) - $signed({1'b0, sum_rail[r]});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic recip_t recip = est.rail_recip[r];
      automatic logic [MAG_W+RECIP_W-1:0] full;
      rail_negative[r] <= rail_delta[r][RAIL_SUM_W];
      rail_mag[r] <= rail_delta[r][RAIL_SUM_W] ? MAG_W'(-rail_delta[r]) : MAG_W'(rail_delta[r]);

      rail_negative2[r] <= rail_negative[r];
      part_hh[r] <= rail_mag[r][MAG_W-1:MAG_LO] * recip[RECIP_W-1:REC_LO];
      part_hl[r] <= rail_mag[r][MAG_W-1:MAG_LO] * recip[REC_LO-1:0];
      part_lh[r] <= rail_mag[r][MAG_LO-1:0] * recip[RECIP_W-1:REC_LO];
      part_ll[r] <= rail_mag[r][MAG_LO-1:0] * recip[REC_LO-1:0];

      rail_negative3[r] <= rail_negative2[r];
      full = ((MAG_W + RECIP_W)'(part_hh[r]) << (MAG_LO + REC_LO)) +
          ((MAG_W + RECIP_W)'(part_hl[r]) << MAG_LO) +
          ((MAG_W + RECIP_W)'(part_lh[r]) << REC_LO) + (MAG_W + RECIP_W)'(part_ll[r]);
      full = full >> RECIP_FRAC;
      rail_amps[r] <= (full > (MAG_W + RECIP_W)'({RAIL_CURRENT_W{1'b1}})) ?
          {RAIL_CURRENT_W{1'b1}} : full[RAIL_CURRENT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget.pred_valid <= 1'b0;
      budget.pkg_pred_delta <= '0;
      for (int r = 0; r < NUM_RAILS; r++) budget.rail_pred_delta[r] <= '0;
    end else begin
      budget.pred_valid <= 1'b0;
      if (state == ST_PRED_SUM && step_last) begin
        budget.pred_valid <= 1'b1;
        budget.pkg_pred_delta <= pkg_delta;
        for (int r = 0; r < NUM_RAILS; r++) begin
          budget.rail_pred_delta[r] <= rail_negative3[r] ? -$signed({1'b0, rail_amps[r]}) :
              $signed({1'b0, rail_amps[r]});
        end
      end
    end
  end

endmodule
