// Droop response of one core

module msk_droop_core
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic warm_rst,
    input droop_t droop_code,
    input droop_t stretch_threshold,
    input droop_t stretch_release,
    input droop_t throttle_threshold,
    input droop_t throttle_release,
    input timer_t persist_cycles,
    input timer_t release_cycles,
    input level_t level,
    input logic grant,
    output logic clk_stretch,
    output logic issue_throttle,
    output level_t cap,
    output logic [ESCALATION_W-1:0] escalations,
    output logic droop_set,
    output logic req,
    output logic req_full,
    output level_t req_from,
    output level_t req_to
);

  localparam level_t CAP_OPEN = level_t'(TOP_LEVEL);
  localparam logic [ESCALATION_W-1:0] ESCALATIONS_MAX = '1;

  droop_t code_q;
  logic stretch_q;
  logic throttle_q;
  logic droop_set_q;

  logic over_stretch;
  logic over_throttle;
  logic holds_stretch;
  logic holds_throttle;
  logic stretch_next;
  logic quiet;

  timer_t persist_q;
  logic persisted;
  logic escalate;
  level_t cap_q;
  level_t cap_down;
  level_t level_down;
  level_t cap_escalated;
  logic [ESCALATION_W-1:0] escalations_q;

  timer_t quiet_q;
  logic quiet_long;
  logic req_live;
  logic granted;
  logic withdraw;
  logic rest_q;
  logic step_due;
  logic req_q;
  logic req_full_q;
  level_t req_from_q;
  level_t req_to_q;

  // Port register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q <= '0;
    end else begin
      code_q <= droop_code;
    end
  end

  // Compare with the four levels
  assign over_stretch = code_q >= stretch_threshold;
  assign over_throttle = code_q >= throttle_threshold;
  assign holds_stretch = code_q >= stretch_release;
  assign holds_throttle = code_q >= throttle_release;

  assign stretch_next = over_stretch | over_throttle | (stretch_q & holds_stretch);
  assign quiet = ~(over_stretch | over_throttle | holds_stretch | holds_throttle);

  // Release steps
  // The limiter qualifies its grant with this request combinationally, so it
  // is formed from registers only. A grant in the cycle a crossing reaches the
  // port therefore still takes effect, and the crossing withdraws the request
  // one cycle later, when it is in the port register.
  assign req_live = req_q & quiet;
  assign granted = req_live & grant;
  assign withdraw = req_q & ~req_live;
  assign quiet_long = quiet_q >= release_cycles;
  assign step_due = quiet & quiet_long & ~req_q & ~rest_q & (throttle_q | (cap_q != CAP_OPEN));

  // Stretch, throttle and the rise pulse
  // A reset of the block alone keeps throttle, which is then released through
  // the ramp limiter like any other throttle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stretch_q   <= 1'b0;
      throttle_q  <= throttle_q & warm_rst;
      droop_set_q <= 1'b0;
    end else begin
      stretch_q   <= stretch_next;
      throttle_q  <= over_throttle | (throttle_q & ~(granted & req_full_q));
      droop_set_q <= stretch_next & ~stretch_q;
    end
  end

  // Persistence counter
  assign persisted = persist_q >= persist_cycles;
  assign escalate  = stretch_q & persisted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      persist_q <= '0;
    end else if (stretch_q && !persisted) begin
      persist_q <= persist_q + timer_t'(1);
    end else begin
      persist_q <= '0;
    end
  end

  // Escalated cap, max(min(cap, level) - 1, 0)
  assign cap_down = (cap_q == '0) ? '0 : cap_q - level_t'(1);
  assign level_down = (level == '0) ? '0 : level - level_t'(1);
  assign cap_escalated = (cap_q <= level) ? cap_down : level_down;

  // Droop cap, an escalation wins over a grant
  // A reset of the block alone keeps the cap as it keeps throttle, so that the
  // first levels after it stay below a cap set by a droop that may persist.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q <= warm_rst ? cap_q : CAP_OPEN;
    end else if (escalate) begin
      cap_q <= cap_escalated;
    end else if (granted && !req_full_q) begin
      cap_q <= cap_q + level_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      escalations_q <= '0;
    end else if (escalate && escalations_q != ESCALATIONS_MAX) begin
      escalations_q <= escalations_q + 1'b1;
    end
  end

  // Quiet counter, held at the release time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!quiet || granted) begin
      quiet_q <= '0;
    end else if (!quiet_long) begin
      quiet_q <= quiet_q + timer_t'(1);
    end
  end

  // Ramp request, throttle before cap
  // A cap raise carries equal levels, so it is charged no current. The clock
  // raise that follows it is charged the step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      req_full_q <= 1'b0;
      req_from_q <= '0;
      req_to_q <= '0;
    end else if (step_due) begin
      req_q <= 1'b1;
      req_full_q <= throttle_q;
      req_from_q <= throttle_q ? level : cap_q + level_t'(1);
      req_to_q <= throttle_q ? level : cap_q + level_t'(1);
    end else if (granted || withdraw) begin
      req_q <= 1'b0;
    end
  end

  // Keep the request low for a second cycle after a withdrawal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest_q <= 1'b0;
    end else begin
      rest_q <= withdraw;
    end
  end

  // Outputs
  assign clk_stretch = stretch_q;
  assign issue_throttle = throttle_q;
  assign cap = cap_q;
  assign escalations = escalations_q;
  assign droop_set = droop_set_q;
  assign req = req_live;
  assign req_full = req_full_q;
  assign req_from = req_from_q;
  assign req_to = req_to_q;

endmodule
