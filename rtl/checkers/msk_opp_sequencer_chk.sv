// Operating-point sequencer checker

module msk_opp_sequencer_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic init_go,
    input level_t init_level,
    input vcode_t [NUM_LEVELS-1:0] op_vmin,
    input timer_t vreg_timeout,
    input timer_t clk_timeout,
    input slew_t slew_step,
    input logic [NUM_CORES-1:0] droop_hold,
    input level_t [NUM_CORES-1:0] droop_cap,
    input level_t [NUM_CORES-1:0] thermal_cap,

    input logic   [NUM_CORES-1:0] ramp_req,
    input level_t [NUM_CORES-1:0] ramp_from,
    input level_t [NUM_CORES-1:0] ramp_to,
    input logic   [NUM_CORES-1:0] ramp_grant,

    input logic   [NUM_CORES-1:0] clk_issue,
    input level_t [NUM_CORES-1:0] clk_issue_level,
    input level_t [NUM_CORES-1:0] ceiling,
    input level_t [NUM_CORES-1:0] last_req,
    input vcode_t [NUM_RAILS-1:0] vfloor,
    input logic   [NUM_RAILS-1:0] rail_running,
    input logic   [NUM_RAILS-1:0] vreg_timeout_fault,
    input logic   [NUM_CORES-1:0] clk_timeout_fault,
    input logic   [NUM_RAILS-1:0] vreg_stray_fault,
    input logic   [NUM_CORES-1:0] clk_stray_fault,

    input vcode_t [NUM_RAILS-1:0] vreg_code,
    input logic [NUM_RAILS-1:0] vreg_req,
    input logic [NUM_RAILS-1:0] vreg_ack,
    input clk_code_t [NUM_CORES-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack
);

  localparam int unsigned RAIL_CORES = NUM_CORES / NUM_RAILS;
  localparam int unsigned VOLT_W = VRAIL_W + SLEW_FRAC;
  localparam int unsigned VOLT_PER_CODE = VRAIL_PER_VCODE << SLEW_FRAC;

  typedef logic [VOLT_W-1:0] volt_t;

  timer_t vreg_limit;
  timer_t clk_limit;

  // A timeout of 0 behaves as 1
  assign vreg_limit = (vreg_timeout == '0) ? timer_t'(1) : vreg_timeout;
  assign clk_limit  = (clk_timeout == '0) ? timer_t'(1) : clk_timeout;

  // Restart guard of every channel, the regulators first
  localparam int unsigned CHANNELS = NUM_RAILS + NUM_CORES;

  logic [CHANNELS-1:0] chan_req;
  logic [CHANNELS-1:0] chan_ack;
  logic [CHANNELS-1:0] chan_timeout;
  logic [CHANNELS-1:0] chan_stray;

  assign chan_req = {clkgen_req, vreg_req};
  assign chan_ack = {clkgen_ack, vreg_ack};
  assign chan_timeout = {clk_timeout_fault, vreg_timeout_fault};
  assign chan_stray = {clk_stray_fault, vreg_stray_fault};

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_guard
    timer_t limit;
    timer_t low_run;
    timer_t high_run;
    timer_t low_now;
    timer_t high_now;
    logic guard_done;
    logic held_full;
    logic held_short;

    assign limit = (channel < NUM_RAILS) ? vreg_limit : clk_limit;

    // Runs of the acknowledge's level since reset, this cycle included
    assign low_now = chan_ack[channel] ? '0 : ((low_run == '1) ? low_run : low_run + timer_t'(1));
    assign high_now = !chan_ack[channel] ? '0
        : ((high_run == '1) ? high_run : high_run + timer_t'(1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        low_run <= '0;
        high_run <= '0;
        guard_done <= 1'b0;
        held_full <= 1'b0;
        held_short <= 1'b0;
      end else begin
        low_run <= low_now;
        high_run <= high_now;
        if (low_now >= limit) guard_done <= 1'b1;
        held_full <= !guard_done && (high_now == limit);
        held_short <= !guard_done && !chan_timeout[channel] && (high_now < limit);
      end
    end

    // No request until the acknowledge has been low for a full timeout
    guard_no_request :
    assert property (@(posedge clk) disable iff (!rst_n) !guard_done |-> !chan_req[channel]);

    // An acknowledge high for a full timeout in the guard faults the channel
    guard_held_fault :
    assert property (@(posedge clk) disable iff (!rst_n) held_full |-> chan_timeout[channel]);

    // Nothing else faults the channel in the guard
    guard_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) !guard_done |-> !chan_stray[channel]);
    guard_timeout_cause :
    assert property (@(posedge clk) disable iff (!rst_n) held_short |-> !chan_timeout[channel]);
  end

  // Nothing is requested before the first enable
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_go |-> (vreg_req == '0) && (clkgen_req == '0));

  // Regulator channels
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    timer_t age;
    logic   req_q;
    logic   ack_q;
    vcode_t code_q;
    logic   hold_q;
    logic   rise;
    logic   fall;

    always_ff @(posedge clk) begin
      if (!rst_n || !vreg_req[rail]) age <= '0;
      else if (age != '1) age <= age + timer_t'(1);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_q  <= 1'b0;
        ack_q  <= 1'b1;
        code_q <= '0;
        hold_q <= 1'b0;
      end else begin
        req_q  <= vreg_req[rail];
        ack_q  <= vreg_ack[rail];
        code_q <= vreg_code[rail];
        hold_q <= |droop_hold[rail*RAIL_CORES+:RAIL_CORES];
      end
    end

    assign rise = vreg_req[rail] & ~req_q;
    assign fall = ~vreg_req[rail] & req_q;

    // Four-phase rules
    assert property (@(posedge clk) disable iff (!rst_n) rise |-> !ack_q);
    assert property (@(posedge clk) disable iff (!rst_n)
        vreg_req[rail] && req_q |-> (vreg_code[rail] == code_q));

    // Acknowledged or dropped within the timeout, then faulted with a safe floor
    assert property (@(posedge clk) disable iff (!rst_n) !vreg_req[rail] || (age < vreg_limit));
    assert property (@(posedge clk) disable iff (!rst_n) fall && !ack_q |-> vreg_timeout_fault[rail]);
    assert property (@(posedge clk) disable iff (!rst_n) vfloor[rail] <= vreg_code[rail]);

    // No voltage decrease under droop hold
    assert property (@(posedge clk) disable iff (!rst_n)
        rise && (vreg_code[rail] < code_q) |-> !hold_q);

    // A timeout leaves the floor at or below the dropped code
    vreg_timeout_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        fall && !ack_q |-> vreg_timeout_fault[rail] && (vfloor[rail] <= code_q));
  end

  // Lowest voltage each rail can be at. A regulator may take a lower code as soon as it is
  // requested and land on it at once, but a higher code only from its acknowledge and at the
  // programmed slew. The rail is unknown until its first acknowledge after reset, and is then
  // taken to start from op_vmin[0], because every code the sequencer sends is at least that.
  volt_t [NUM_RAILS-1:0] rail_volt;
  logic  [NUM_RAILS-1:0] rail_known;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail_volt
    vcode_t taken;
    volt_t  goal;
    volt_t  step;

    assign goal = volt_t'(taken) * volt_t'(VOLT_PER_CODE);
    assign step = (slew_step == '0) ? volt_t'(1) : volt_t'(slew_step);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rail_known[rail] <= 1'b0;
        taken <= '0;
        rail_volt[rail] <= '0;
      end else begin
        if (vreg_req[rail] && vreg_ack[rail]) rail_known[rail] <= 1'b1;
        if (vreg_req[rail] && (vreg_ack[rail] || (vreg_code[rail] < taken))) begin
          taken <= vreg_code[rail];
        end
        if (!rail_known[rail]) rail_volt[rail] <= volt_t'(op_vmin[0]) * volt_t'(VOLT_PER_CODE);
        else if (goal <= rail_volt[rail]) rail_volt[rail] <= goal;
        else if (goal - rail_volt[rail] > step) rail_volt[rail] <= rail_volt[rail] + step;
        else rail_volt[rail] <= goal;
      end
    end
  end

  // Highest level each core's clock can run at. A clock generator may take a higher level as
  // soon as it is requested, but a lower one only from its acknowledge.
  level_t [NUM_CORES-1:0] core_level;
  logic   [NUM_CORES-1:0] core_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_known <= '0;
      core_level <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (clkgen_req[core] && (clkgen_ack[core] || !core_known[core]
            || (last_req[core] > core_level[core]))) begin
          core_known[core] <= 1'b1;
          core_level[core] <= last_req[core];
        end
      end
    end
  end

  // Clock channels, ramp requests and the voltage invariant
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    localparam int unsigned RAIL = core / RAIL_CORES;

    timer_t age;
    logic req_q;
    logic ack_q;
    clk_code_t code_q;
    logic rise;
    logic fall;

    always_ff @(posedge clk) begin
      if (!rst_n || !clkgen_req[core]) age <= '0;
      else if (age != '1) age <= age + timer_t'(1);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_q  <= 1'b0;
        ack_q  <= 1'b1;
        code_q <= '0;
      end else begin
        req_q  <= clkgen_req[core];
        ack_q  <= clkgen_ack[core];
        code_q <= clkgen_code[core];
      end
    end

    assign rise = clkgen_req[core] & ~req_q;
    assign fall = ~clkgen_req[core] & req_q;

    // Four-phase rules
    assert property (@(posedge clk) disable iff (!rst_n) rise |-> !ack_q);
    assert property (@(posedge clk) disable iff (!rst_n)
        clkgen_req[core] && req_q |-> (clkgen_code[core] == code_q));

    // Acknowledged or dropped within the timeout, then faulted with a safe ceiling
    assert property (@(posedge clk) disable iff (!rst_n) !clkgen_req[core] || (age < clk_limit));
    assert property (@(posedge clk) disable iff (!rst_n) fall && !ack_q |-> clk_timeout_fault[core]);
    assert property (@(posedge clk) disable iff (!rst_n) ceiling[core] >= last_req[core]);

    // Ramp requests held until granted, increases only
    assert property (@(posedge clk) disable iff (!rst_n)
        ramp_req[core] && !ramp_grant[core] |=> ramp_req[core]);
    assert property (@(posedge clk) disable iff (!rst_n)
        ramp_req[core] |-> (ramp_to[core] > ramp_from[core]));

    // An increase obeys the droop and thermal caps of its own cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_running[RAIL] && clk_issue[core] && (clk_issue_level[core] > last_req[core]) |->
        (clk_issue_level[core] <= droop_cap[core]) && (clk_issue_level[core] <= thermal_cap[core]));

    // An initialization request obeys the initial level and the caps of its own cycle
    init_request_capped :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rail_running[RAIL] && clk_issue[core] |->
        (clk_issue_level[core] <= init_level) && (clk_issue_level[core] <= droop_cap[core])
        && (clk_issue_level[core] <= thermal_cap[core]));

    // Only level 0 before the rail is known to be at the top voltage
    init_request_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rail_running[RAIL] && clk_issue[core] && (vfloor[RAIL] < op_vmin[TOP_LEVEL]) |->
        (clk_issue_level[core] == '0));

    // The rail floor covers the core ceiling
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_running[RAIL] |-> (op_vmin[ceiling[core]] <= vfloor[RAIL]));

    // No rail is below the table voltage of a core's level
    rail_voltage_safe :
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_known[RAIL] && core_known[core] |->
        (rail_volt[RAIL] >= volt_t'(op_vmin[core_level[core]]) * volt_t'(VOLT_PER_CODE)));
  end

endmodule

bind msk_opp_sequencer msk_opp_sequencer_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_go(init_go),
    .init_level(cfg.init_level),
    .op_vmin(cfg.op_vmin),
    .vreg_timeout(cfg.vreg_timeout),
    .clk_timeout(cfg.clk_timeout),
    .slew_step(cfg.slew_step),
    .droop_hold(droop_hold),
    .droop_cap(droop_cap.cap),
    .thermal_cap(thermal_cap.cap),
    .ramp_req(ramp.req),
    .ramp_from(ramp.from_level),
    .ramp_to(ramp.to_level),
    .ramp_grant(ramp.grant),
    .clk_issue(clk_issue),
    .clk_issue_level(clk_issue_level),
    .ceiling(ceiling),
    .last_req(last_req),
    .vfloor(vfloor),
    .rail_running(rail_running),
    .vreg_timeout_fault(vreg_timeout_fault),
    .clk_timeout_fault(clk_timeout_fault),
    .vreg_stray_fault(vreg_stray_fault),
    .clk_stray_fault(clk_stray_fault),
    .vreg_code(vreg_code),
    .vreg_req(vreg_req),
    .vreg_ack(vreg_ack),
    .clkgen_code(clkgen_code),
    .clkgen_req(clkgen_req),
    .clkgen_ack(clkgen_ack)
);
