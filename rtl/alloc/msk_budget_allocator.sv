// Budget allocator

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
  localparam int unsigned DELTA_W = POWER_W + LOCAL_W + 1;

  // Schedule
  localparam int unsigned PRICE_LATENCY = 8;
  localparam int unsigned SUM_LATENCY = CORE_W;
  localparam int unsigned FILL_LATENCY = 4 + LOCAL_W + CORE_W;
  localparam int unsigned PASS_LEN = (NUM_RAILS > PRICE_LATENCY) ? NUM_RAILS : PRICE_LATENCY + 1;
  localparam int unsigned DRAIN_LEN = NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned PREP_LEN = NUM_RAILS + 3;
  localparam int unsigned PRED_SUM_LEN = SUM_LATENCY + 6;
  localparam int unsigned DEMAND_LEAD = 4;
  localparam int unsigned DEMAND_LEN = DEMAND_LEAD + 2 * NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned FILL_LEN = SUM_LATENCY + 3 + FILL_LATENCY;
  localparam int unsigned TRIM_LEN = 6 + CORE_W;
  localparam int unsigned GUARD_START = 3;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned ROTATE_W = 4;

  // Rails are taken in turn by the low bits of the step, and the trim
  // candidates are priced in the fill pass's drain cycles
  if ((NUM_RAILS & (NUM_RAILS - 1)) != 0) begin : g_rails_check
    $error("the rail count must be a power of two");
  end
  if (2 * NUM_RAILS > DRAIN_LEN) begin : g_drain_check
    $error("the fill pass drains too fast to price the trim candidates");
  end

  // Sequencer states
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PREP,
    ST_PRED,
    ST_PRED_SUM,
    ST_DEMAND,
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
    ST_TRIM,
    ST_OUT
  } state_e;

  // Pass kinds carried with each price
  typedef enum logic [3:0] {
    PASS_FLOOR,
    PASS_OWN_COARSE,
    PASS_OWN_FINE,
    PASS_RAIL_COARSE,
    PASS_RAIL_FINE,
    PASS_FINAL,
    PASS_TRIM,
    PASS_PRED,
    PASS_DEMAND_FIRST,
    PASS_DEMAND_SECOND
  } pass_e;

  localparam int unsigned TAG_W = 4 + GROUP_W;

  state_e state;
  state_e state_next;
  logic [STEP_W-1:0] step;
  logic prep_pending;
  logic alloc_pending;
  logic pred_pending;
  logic demand_pending;
  logic [CORE_W-1:0] rot;
  logic [ROTATE_W-1:0] rotate_count;

  // Mirrors of interface strobes for the bound checker
  logic grant_valid;
  logic alloc_run;
  logic alloc_busy;
  logic pred_strobe;
  logic fill_valid;
  logic trim_valid;
  assign grant_valid = budget.valid;
  assign pred_strobe = budget.pred_valid;
  assign alloc_run   = !(state inside {ST_IDLE, ST_PREP, ST_PRED, ST_PRED_SUM, ST_DEMAND});
  assign alloc_busy  = alloc_pending || alloc_run;
  assign fill_valid  = (state == ST_TRIM) && (step == '0);
  assign trim_valid  = (state == ST_OUT) && (step == '0);

  // Tables latched for each commit
  activity_t act_unit[NUM_CORES];
  freq_t [NUM_LEVELS-1:0] freq_l;
  leak_t [LEAK_ENTRIES-1:0] leak_l;
  scale_t [NUM_LEVELS-1:0] vscale_l;
  logic [VOFF_W-1:0] voffset_l[NUM_LEVELS];
  logic [NUM_CORES-1:0] wake_l;
  logic tables_ready;
  power_t window_power[NUM_CORES];
  power_t previous_power[NUM_CORES];

  // Inputs latched with the capping result
  budget_t grant_l;
  budget_t rail_budget_l[NUM_RAILS];
  power_t thermal_l[NUM_CORES];
  temp_t temp_l[NUM_CORES];
  level_t ceil_l[NUM_CORES];
  level_t floor_l[NUM_CORES];
  policy_e policy_l;
  logic [POL_COUNT_W-1:0] count_l;
  level_t kfloor[NUM_RAILS];
  logic [NUM_CORES-1:0] active;

  // Levels of the demand pass
  class_t class_l[NUM_CORES];
  logic [NUM_CORES-1:0] can_raise;
  logic [NUM_CORES-1:0] can_cut;
  level_t demand_ceil[NUM_CORES];
  level_t demand_ceil_volt[NUM_CORES];
  level_t demand_hold[NUM_CORES];
  level_t demand_hold_volt[NUM_CORES];
  level_t demand_up[NUM_CORES];
  level_t demand_up_volt[NUM_CORES];
  level_t demand_down[NUM_CORES];
  level_t demand_down_volt[NUM_CORES];

  // Window and committed levels for the predictor
  level_t lvl_window[NUM_CORES];
  level_t lvl_commit[NUM_CORES];
  level_t kwindow[NUM_RAILS];
  level_t kcommit[NUM_RAILS];

  // Working state
  level_t krail[NUM_RAILS];
  level_t lo[NUM_CORES];
  power_t floor_price[NUM_CORES];
  power_t price[NUM_CORES];
  power_t price_up[NUM_CORES];
  power_t price_volt[NUM_CORES];
  power_t price_low[NUM_CORES];
  power_t price_low_volt[NUM_CORES];
  power_t core_budget[NUM_CORES];
  limit_e binding[NUM_CORES];
  power_t pred_window[NUM_CORES];
  power_t pred_commit[NUM_CORES];
  power_t demand_price[NUM_CORES];
  power_t demand_floor[NUM_CORES];
  power_t hold_price[NUM_CORES];
  power_t raise_price[NUM_CORES];
  power_t cut_price[NUM_CORES];
  logic [NUM_CORES-1:0] fill_accept;
  logic [NUM_CORES-1:0] fill_lift;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic share_valid;
  logic guard_out_valid;
  logic scan_busy;
  logic scan_start;
  logic grant_seen;
  logic [STEP_W-1:0] state_len;
  logic step_last;

  // A capping result stops the predictor and the demand pass
  assign grant_seen = alloc_pending || budget.valid;

  always_comb begin
    unique case (state)
      ST_PREP: state_len = STEP_W'(PREP_LEN);
      ST_PRED: state_len = STEP_W'(DRAIN_LEN);
      ST_PRED_SUM: state_len = STEP_W'(PRED_SUM_LEN);
      ST_DEMAND: state_len = STEP_W'(DEMAND_LEN);
      ST_START: state_len = STEP_W'(1);
      ST_FLOOR: state_len = STEP_W'(DRAIN_LEN);
      ST_OWN_COARSE: state_len = STEP_W'(PASS_LEN);
      ST_OWN_FINE: state_len = STEP_W'(DRAIN_LEN);
      ST_VOLT: state_len = STEP_W'(1);
      ST_RAIL_COARSE: state_len = STEP_W'(PASS_LEN);
      ST_RAIL_FINE: state_len = STEP_W'(DRAIN_LEN);
      ST_FINAL: state_len = STEP_W'(DRAIN_LEN);
      ST_FILL: state_len = STEP_W'(FILL_LEN);
      ST_TRIM: state_len = STEP_W'(TRIM_LEN);
      default: state_len = '1;
    endcase
  end

  assign step_last = (step == state_len - 1'b1);

  always_comb begin
    state_next = state;
    unique case (state)
      ST_IDLE: begin
        if (prep_pending) state_next = ST_PREP;
        else if (alloc_pending) state_next = ST_START;
        else if (pred_pending) state_next = ST_PRED;
        else if (demand_pending && !scan_busy && !scan_start) state_next = ST_DEMAND;
      end
      ST_PREP: if (step_last) state_next = ST_IDLE;
      ST_PRED: begin
        if (grant_seen) state_next = ST_IDLE;
        else if (step_last) state_next = ST_PRED_SUM;
      end
      ST_PRED_SUM, ST_DEMAND: if (grant_seen || step_last) state_next = ST_IDLE;
      ST_START: state_next = ST_FLOOR;
      ST_FLOOR: if (step_last) state_next = ST_SHARE;
      ST_SHARE: if (share_valid) state_next = ST_OWN_COARSE;
      ST_OWN_COARSE: if (step_last) state_next = ST_OWN_FINE;
      ST_OWN_FINE: if (step_last) state_next = ST_VOLT;
      ST_VOLT: state_next = ST_RAIL_COARSE;
      ST_RAIL_COARSE: if (step_last) state_next = ST_RAIL_FINE;
      ST_RAIL_FINE: if (step_last) state_next = ST_FINAL;
      ST_FINAL: if (step_last) state_next = ST_FILL;
      ST_FILL: if (step_last) state_next = ST_TRIM;
      ST_TRIM: if (step_last) state_next = ST_OUT;
      ST_OUT: if (guard_out_valid) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= '0;
      prep_pending <= 1'b0;
      alloc_pending <= 1'b0;
      pred_pending <= 1'b0;
      demand_pending <= 1'b0;
      rot <= '0;
      rotate_count <= '0;
    end else begin
      state <= state_next;
      step  <= (state_next == state) ? step + 1'b1 : '0;
      if (est.window_done) prep_pending <= 1'b1;
      if (budget.valid) alloc_pending <= 1'b1;

      // Take the job that starts
      if (state == ST_IDLE) begin
        step <= '0;
        unique case (state_next)
          ST_PREP:   prep_pending <= est.window_done;
          ST_START:  alloc_pending <= budget.valid;
          ST_PRED:   pred_pending <= 1'b0;
          ST_DEMAND: demand_pending <= 1'b0;
          default:   ;
        endcase
      end

      // The commit work sets the predictor and the demand pass pending
      if (state == ST_PREP && step_last) begin
        pred_pending   <= 1'b1;
        demand_pending <= 1'b1;
      end

      // A stopped job runs again after the allocation
      if (state inside {ST_PRED, ST_PRED_SUM} && grant_seen) pred_pending <= 1'b1;
      if (state == ST_DEMAND && grant_seen) demand_pending <= 1'b1;

      // Move the start of the rotation once every 2^ROTATE_W allocations, so
      // that equal cores do not trade levels and rail lifts every period
      if (state == ST_OUT && guard_out_valid) begin
        rotate_count <= rotate_count + 1'b1;
        if (&rotate_count) rot <= rot + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit work, capping result latch and demand pass levels
  // ---------------------------------------------------------------------------

  logic prep_issue;
  logic prep_load;
  logic prep_first;
  logic alloc_first;
  logic demand_first;
  logic [GROUP_W-1:0] prep_group;
  assign prep_issue = (state == ST_PREP) && (step < STEP_W'(NUM_RAILS));
  assign prep_load = state == ST_PREP;
  assign prep_first = (state == ST_PREP) && (step == '0);
  assign alloc_first = state == ST_START;
  assign demand_first = (state == ST_DEMAND) && (step == '0);
  assign prep_group = GROUP_W'(step);

  msk_alloc_inputs #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_inputs (
      .clk(clk),
      .rst_n(rst_n),
      .prep_issue(prep_issue),
      .prep_load(prep_load),
      .prep_first(prep_first),
      .prep_group(prep_group),
      .alloc_first(alloc_first),
      .demand_first(demand_first),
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
      .wake_l(wake_l),
      .tables_ready(tables_ready),
      .window_power(window_power),
      .previous_power(previous_power),
      .grant_l(grant_l),
      .rail_budget_l(rail_budget_l),
      .thermal_l(thermal_l),
      .temp_l(temp_l),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .policy_l(policy_l),
      .count_l(count_l),
      .kfloor(kfloor),
      .active(active),
      .class_l(class_l),
      .can_raise(can_raise),
      .can_cut(can_cut),
      // verilator lint_off PINCONNECTEMPTY
      .demand_ceil(),
      .demand_ceil_volt(),
      // verilator lint_on PINCONNECTEMPTY
      .demand_hold(demand_hold),
      .demand_hold_volt(demand_hold_volt),
      .demand_up(demand_up),
      .demand_up_volt(demand_up_volt),
      .demand_down(demand_down),
      .demand_down_volt(demand_down_volt),
      .lvl_window(lvl_window),
      .lvl_commit(lvl_commit),
      .kwindow(kwindow),
      .kcommit(kcommit)
  );

  msk_alloc_demand_ceiling #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_demand_ceiling (
      .clk(clk),
      .ceil_l(ceil_l),
      .floor_l(floor_l),
      .kfloor(kfloor),
      .demand_ceil(demand_ceil),
      .demand_ceil_volt(demand_ceil_volt)
  );

  // ---------------------------------------------------------------------------
  // Price lanes: one rail's cores per cycle, three candidates per core
  // ---------------------------------------------------------------------------

  logic pass_issue;
  pass_e pass_kind;
  logic [GROUP_W-1:0] pass_group;

  always_comb begin
    automatic logic issuing = 1'b1;
    automatic logic [STEP_W-1:0] first = '0;
    automatic logic [STEP_W-1:0] count = STEP_W'(NUM_RAILS);
    pass_kind = PASS_FLOOR;
    unique case (state)
      ST_PRED: pass_kind = PASS_PRED;
      ST_FLOOR: pass_kind = PASS_FLOOR;
      ST_OWN_COARSE: pass_kind = PASS_OWN_COARSE;
      ST_OWN_FINE: pass_kind = PASS_OWN_FINE;
      ST_RAIL_COARSE: pass_kind = PASS_RAIL_COARSE;
      ST_RAIL_FINE: pass_kind = PASS_RAIL_FINE;
      // Price the trim candidates right behind the fill candidates
      ST_FINAL: begin
        pass_kind = (step < STEP_W'(NUM_RAILS)) ? PASS_FINAL : PASS_TRIM;
        count = STEP_W'(2 * NUM_RAILS);
      end
      // Two sweeps after the lead cycles that form the levels
      ST_DEMAND: begin
        pass_kind = (step < STEP_W'(DEMAND_LEAD + NUM_RAILS)) ? PASS_DEMAND_FIRST :
            PASS_DEMAND_SECOND;
        first = STEP_W'(DEMAND_LEAD);
        count = STEP_W'(2 * NUM_RAILS);
      end
      default: issuing = 1'b0;
    endcase
    pass_issue = 1'b0;
    if (issuing && step >= first && step < first + count) begin
      pass_issue = 1'b1;
    end
    pass_group = (NUM_RAILS > 1) ? GROUP_W'(step - first) : '0;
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

  typedef logic [NUM_LEVELS-1:0] reach_t;

  // Bit k is set when the level is at least k
  function automatic reach_t reach_of(level_t value);
    reach_t reach;
    for (int k = 0; k < NUM_LEVELS; k++) reach[k] = value >= level_t'(k);
    return reach;
  endfunction

  // Top level of an OR of reach codes, a maximum with no chain of compares
  function automatic level_t top_of(reach_t reach);
    level_t top = '0;
    for (int k = 1; k < NUM_LEVELS; k++) begin
      if (reach[k]) top = level_t'(k);
    end
    return top;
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

  // Step each core's level search
  always_ff @(posedge clk) begin
    if (alloc_first || state == ST_VOLT) begin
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
        if (back_kind inside {PASS_OWN_COARSE, PASS_OWN_FINE, PASS_RAIL_COARSE, PASS_RAIL_FINE}) begin
          lo[c] <= next;
        end
      end
    end
  end

  // Plan each rail's voltage from its floor and the own levels of its cores
  // that set it. A core priced at wake activity can afford a high level at
  // its own voltage, so it sets the rail only where every core of the rail
  // is priced that way.
  always_ff @(posedge clk) begin
    if (state == ST_VOLT) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic logic   all_wake = &wake_l[r*PER_RAIL+:PER_RAIL];
        automatic reach_t reach = reach_of(kfloor[r]);
        for (int j = 0; j < PER_RAIL; j++) begin
          if (all_wake || !wake_l[r*PER_RAIL+j]) reach = reach | reach_of(lo[r*PER_RAIL+j]);
        end
        krail[r] <= top_of(reach);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared sum trees
  // ---------------------------------------------------------------------------

  power_t sum_in[NUM_CORES];
  logic [RAIL_SUM_W-1:0] sum_rail[NUM_RAILS];
  logic [PKG_SUM_W-1:0] sum_total;
  power_t fill_price[NUM_CORES];
  power_t final_price[NUM_CORES];

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      unique case (state)
        ST_PRED, ST_PRED_SUM: sum_in[c] = pred_window[c];
        ST_FINAL, ST_FILL: sum_in[c] = price[c];
        ST_TRIM: sum_in[c] = fill_price[c];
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

  // The commit tree sums the voltage steps during the fill round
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
  // Demand scan
  // ---------------------------------------------------------------------------

  logic scan_hold;
  demand_entry_t bank[NUM_CORES];
  level_t bank_ceiling[NUM_CORES];
  key_t demand_total;
  key_t hold_total;
  logic [DEMAND_RECIP_W-1:0] demand_recip;
  logic [DEMAND_SHIFT_W-1:0] demand_shift;

  // Start the scan in the cycle after the pass, as the last prices come in,
  // unless a capping result stopped the pass
  always_ff @(posedge clk) begin
    if (!rst_n) scan_start <= 1'b0;
    else scan_start <= (state == ST_DEMAND) && step_last && !grant_seen;
  end

  // Keep the bank in force from the capping result to the allocation's end
  assign scan_hold = alloc_pending || budget.valid || alloc_run;

  msk_alloc_scan #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(scan_start),
      .demand_price(demand_price),
      .floor_price(demand_floor),
      .hold_price(hold_price),
      .raise_price(raise_price),
      .cut_price(cut_price),
      .window_power(window_power),
      .previous_power(previous_power),
      .class_id(class_l),
      .ceiling(ceil_l),
      .can_raise(can_raise),
      .can_cut(can_cut),
      .hold(scan_hold),
      .busy(scan_busy),
      .bank(bank),
      .bank_ceiling(bank_ceiling),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift)
  );

  // ---------------------------------------------------------------------------
  // Shares and core budgets
  // ---------------------------------------------------------------------------

  logic share_capture;
  logic share_pkg_floored;
  logic [NUM_RAILS-1:0] share_rail_floored;
  logic [NUM_CORES-1:0] share_thermal_floored;
  assign share_capture = (state == ST_SHARE) && (step == STEP_W'(SUM_LATENCY));

  msk_alloc_share #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_share (
      .clk(clk),
      .rst_n(rst_n),
      .capture(share_capture),
      .policy(policy_l),
      .count(count_l),
      .active(active),
      .ceiling(ceil_l),
      .bank_ceiling(bank_ceiling),
      .floor_total(sum_total),
      .floor_rail(sum_rail),
      .floor_price(floor_price),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .thermal(thermal_l),
      .bank(bank),
      .demand_total(demand_total),
      .hold_total(hold_total),
      .demand_recip(demand_recip),
      .demand_shift(demand_shift),
      .out_valid(share_valid),
      .core_budget(core_budget),
      .binding(binding),
      .pkg_floored(share_pkg_floored),
      .rail_floored(share_rail_floored),
      .thermal_floored(share_thermal_floored)
  );

  // ---------------------------------------------------------------------------
  // Fill round and trim pass
  // ---------------------------------------------------------------------------

  logic fill_capture;
  logic [NUM_CORES-1:0] fill_rail_accept;
  logic [NUM_CORES-1:0] fill_payer;
  logic [NUM_RAILS-1:0] fill_lifted;
  logic [DELTA_W-1:0] fill_delta[NUM_CORES];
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
      .delta(fill_delta),
      .rail_accept(fill_rail_accept),
      .accept(fill_accept),
      .lift(fill_lift),
      .payer(fill_payer),
      .lifted(fill_lifted)
  );

  logic trim_total_take;
  logic trim_keep;
  logic [NUM_CORES-1:0] trim_star;
  logic [NUM_CORES-1:0] trim_taken;
  level_t final_level[NUM_CORES];
  assign trim_total_take = (state == ST_TRIM) && (step == STEP_W'(SUM_LATENCY + 1));

  msk_alloc_trim #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_trim (
      .clk(clk),
      .total_take(trim_total_take),
      .accept(fill_accept),
      .rail_accept(fill_rail_accept),
      .payer(fill_payer),
      .lifted(fill_lifted),
      .delta(fill_delta),
      .level(lo),
      .floor_level(floor_l),
      .price(price),
      .price_up(price_up),
      .price_volt(price_volt),
      .price_low(price_low),
      .price_low_volt(price_low_volt),
      .grant(grant_l),
      .rot(rot),
      .price_total(sum_total),
      .fill_price(fill_price),
      .keep(trim_keep),
      .star(trim_star),
      .taken(trim_taken),
      .final_level(final_level),
      .final_price(final_price)
  );

  // ---------------------------------------------------------------------------
  // Reasons, flags and budgets out
  // ---------------------------------------------------------------------------

  power_t proposed[NUM_CORES];
  limit_e final_reason[NUM_CORES];
  logic pkg_sat_n;
  logic [NUM_RAILS-1:0] rail_sat_n;
  logic [NUM_CORES-1:0] thermal_sat_n;
  logic sat_capture;
  assign sat_capture = (state == ST_OUT) && (step == STEP_W'(SUM_LATENCY));

  msk_alloc_flags #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_flags (
      .clk(clk),
      .sat_capture(sat_capture),
      .final_level(final_level),
      .final_price(final_price),
      .start_price(price),
      .core_budget(core_budget),
      .binding(binding),
      .ceil_level(ceil_l),
      .floor_level(floor_l),
      .wake(wake_l),
      .thermal(thermal_l),
      .grant(grant_l),
      .rail_budget(rail_budget_l),
      .final_total(sum_total),
      .final_rail(sum_rail),
      .proposed(proposed),
      .final_reason(final_reason),
      .pkg_saturated(pkg_sat_n),
      .rail_saturated(rail_sat_n),
      .thermal_saturated(thermal_sat_n)
  );

  logic guard_in_valid;
  power_t guard_budget[NUM_CORES];
  assign guard_in_valid = (state == ST_OUT) && (step == STEP_W'(GUARD_START));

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

  // An allocation that starts before the first commit has only zero tables
  logic alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_ready <= 1'b0;
    else if (alloc_first) alloc_ready <= tables_ready;
  end

  // Publish the targets and flags
  logic   tgt_valid;
  level_t tgt_level [NUM_CORES];
  power_t tgt_budget[NUM_CORES];
  logic   publish;
  assign publish = (state == ST_OUT) && guard_out_valid;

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
      tgt_valid <= publish;
      if (publish && alloc_ready) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          tgt_level[c] <= final_level[c];
          tgt_budget[c] <= guard_budget[c];
          target.reason[c] <= final_reason[c];
        end
        budget.pkg_floored <= share_pkg_floored;
        budget.rail_floored <= share_rail_floored;
        budget.thermal_floored <= share_thermal_floored;
        budget.pkg_saturated <= pkg_sat_n;
        budget.rail_saturated <= rail_sat_n;
        budget.thermal_saturated <= thermal_sat_n;
      end else if (publish) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          tgt_level[c] <= floor_l[c];
          tgt_budget[c] <= '0;
          target.reason[c] <= LIMIT_NONE;
        end
        budget.pkg_floored <= 1'b0;
        budget.rail_floored <= '0;
        budget.thermal_floored <= '0;
        budget.pkg_saturated <= 1'b0;
        budget.rail_saturated <= '0;
        budget.thermal_saturated <= '0;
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
  assign pred_publish = (state == ST_PRED_SUM) && step_last && !grant_seen;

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
