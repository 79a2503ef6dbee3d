// Allocator job sequencer

module msk_alloc_sequencer
  import msk_pkg::*;
  import msk_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned GROUP_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic window_done,
    input logic grant_valid,
    input logic share_valid,
    input logic guard_out_valid,
    input logic scan_busy,
    input logic scan_start,

    output state_e state,
    output logic [ALLOC_STEP_W-1:0] step,
    output logic step_last,
    output logic alloc_pending,
    output logic grant_seen,
    output logic [CORE_W-1:0] rot,
    output logic pass_issue,
    output pass_e pass_kind,
    output logic [GROUP_W-1:0] pass_group,
    output pass_e pass_kind_next,
    output logic [GROUP_W-1:0] pass_group_next
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned LOCAL_W = $clog2(PER_RAIL);

  // Schedule
  localparam int unsigned PRICE_LATENCY = 8;
  localparam int unsigned SUM_LATENCY = CORE_W;
  localparam int unsigned FILL_LATENCY = 4 + LOCAL_W + CORE_W;
  localparam int unsigned PASS_LEN = (NUM_RAILS > PRICE_LATENCY) ? NUM_RAILS : PRICE_LATENCY + 1;
  localparam int unsigned DRAIN_LEN = NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned RAIL_FIT_LATENCY = PRICE_LATENCY + 2 + LOCAL_W + 1;
  localparam int unsigned RAIL_PASS_LEN = (2 * NUM_RAILS > RAIL_FIT_LATENCY) ? 2 * NUM_RAILS :
      RAIL_FIT_LATENCY;
  localparam int unsigned RAIL_DRAIN_LEN = 2 * NUM_RAILS - 1 + RAIL_FIT_LATENCY;
  localparam int unsigned PREP_LEN = NUM_RAILS + 3;
  localparam int unsigned PRED_SUM_LEN = SUM_LATENCY + 6;
  localparam int unsigned DEMAND_LEAD = 4;
  localparam int unsigned DEMAND_LEN = DEMAND_LEAD + 2 * NUM_RAILS + PRICE_LATENCY;
  localparam int unsigned FILL_LEN = SUM_LATENCY + 3 + FILL_LATENCY;
  localparam int unsigned TRIM_LEN = 6 + CORE_W;
  localparam int unsigned STEP_W = ALLOC_STEP_W;
  localparam int unsigned ROTATE_W = 4;
  localparam int unsigned RESTART_WAIT = PRICE_LATENCY - 2;
  localparam int unsigned RESTART_W = $clog2(RESTART_WAIT + 1);

  // Rails are taken in turn by the low bits of the step, and the trim
  // candidates are priced in the fill pass's drain cycles
  if ((NUM_RAILS & (NUM_RAILS - 1)) != 0) begin : g_rails_check
    $error("the rail count must be a power of two");
  end
  if (2 * NUM_RAILS > DRAIN_LEN) begin : g_drain_check
    $error("the fill pass drains too fast to price the trim candidates");
  end

  state_e state_next;
  logic prep_pending;
  logic pred_pending;
  logic demand_pending;
  logic [ROTATE_W-1:0] rotate_count;
  logic abandon;
  logic [RESTART_W-1:0] restart_wait;

  logic [STEP_W-1:0] state_len;

  // A capping result stops the predictor and the demand pass
  assign grant_seen = alloc_pending || grant_valid;

  // A capping result abandons a running allocation unless its guard ends now
  assign abandon = grant_valid && !(state inside {ST_IDLE, ST_PREP, ST_PRED, ST_PRED_SUM, ST_DEMAND}) &&
      !(state == ST_OUT && guard_out_valid);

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
      ST_RAIL_COARSE: state_len = STEP_W'(RAIL_PASS_LEN);
      ST_RAIL_FINE: state_len = STEP_W'(RAIL_DRAIN_LEN);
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
      // Wait in the cycle of a capping result, and after an abandoned
      // allocation until its prices have left the pipelines
      ST_IDLE: begin
        if (prep_pending) state_next = ST_PREP;
        else if (grant_valid || restart_wait != '0) state_next = ST_IDLE;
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
    if (abandon) state_next = ST_IDLE;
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
      restart_wait <= '0;
    end else begin
      state <= state_next;
      step  <= (state_next == state) ? step + 1'b1 : '0;
      if (window_done) prep_pending <= 1'b1;
      if (grant_valid) alloc_pending <= 1'b1;

      // Count down the drain of an abandoned allocation
      if (abandon) restart_wait <= RESTART_W'(RESTART_WAIT);
      else if (restart_wait != '0) restart_wait <= restart_wait - 1'b1;

      // Take the job that starts
      if (state == ST_IDLE) begin
        step <= '0;
        unique case (state_next)
          ST_PREP:   prep_pending <= window_done;
          ST_START:  alloc_pending <= grant_valid;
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

  // Price passes: one rail's cores per cycle
  typedef struct packed {
    logic issue;
    pass_e kind;
    logic [GROUP_W-1:0] group;
  } pass_plan_t;

  function automatic pass_plan_t plan_pass(state_e at_state, logic [STEP_W-1:0] at_step);
    automatic pass_plan_t plan;
    automatic logic issuing = 1'b1;
    automatic logic twice = 1'b0;
    automatic logic [STEP_W-1:0] first = '0;
    automatic logic [STEP_W-1:0] count = STEP_W'(NUM_RAILS);
    plan.kind = PASS_FLOOR;
    unique case (at_state)
      ST_PRED: plan.kind = PASS_PRED;
      ST_FLOOR: plan.kind = PASS_FLOOR;
      ST_OWN_COARSE: plan.kind = PASS_OWN_COARSE;
      ST_OWN_FINE: plan.kind = PASS_OWN_FINE;
      // Issue every rail twice, at its candidate levels and one level down
      ST_RAIL_COARSE: begin
        plan.kind = at_step[0] ? PASS_RAIL_COARSE_LOW : PASS_RAIL_COARSE;
        twice = 1'b1;
        count = STEP_W'(2 * NUM_RAILS);
      end
      ST_RAIL_FINE: begin
        plan.kind = at_step[0] ? PASS_RAIL_FINE_LOW : PASS_RAIL_FINE;
        twice = 1'b1;
        count = STEP_W'(2 * NUM_RAILS);
      end
      // Price the trim candidates right behind the fill candidates
      ST_FINAL: begin
        plan.kind = (at_step < STEP_W'(NUM_RAILS)) ? PASS_FINAL : PASS_TRIM;
        count = STEP_W'(2 * NUM_RAILS);
      end
      // Two sweeps after the lead cycles that form the levels
      ST_DEMAND: begin
        plan.kind = (at_step < STEP_W'(DEMAND_LEAD + NUM_RAILS)) ? PASS_DEMAND_FIRST :
            PASS_DEMAND_SECOND;
        first = STEP_W'(DEMAND_LEAD);
        count = STEP_W'(2 * NUM_RAILS);
      end
      default: issuing = 1'b0;
    endcase
    plan.issue = 1'b0;
    if (issuing && at_step >= first && at_step < first + count) begin
      plan.issue = 1'b1;
    end
    plan.group = (NUM_RAILS == 1) ? '0 : twice ? GROUP_W'(at_step >> 1) :
        GROUP_W'(at_step - first);
    return plan;
  endfunction

  // Plan each pass a cycle ahead from the next state and step, and hold it in
  // registers, so that the lanes' operand selects start from registers
  logic [STEP_W-1:0] step_next;
  pass_plan_t pass_next;

  assign step_next = (state == ST_IDLE || state_next != state) ? '0 : step + 1'b1;
  assign pass_next = plan_pass(state_next, step_next);
  assign pass_kind_next = pass_next.kind;
  assign pass_group_next = pass_next.group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_issue <= 1'b0;
      pass_kind  <= PASS_FLOOR;
      pass_group <= '0;
    end else begin
      pass_issue <= pass_next.issue;
      pass_kind  <= pass_next.kind;
      pass_group <= pass_next.group;
    end
  end

endmodule
