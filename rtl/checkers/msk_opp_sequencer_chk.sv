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
    input vcode_t [NUM_LEVELS-1:0] op_vmin,
    input timer_t vreg_timeout,
    input timer_t clk_timeout,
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

    input vcode_t [NUM_RAILS-1:0] vreg_code,
    input logic [NUM_RAILS-1:0] vreg_req,
    input logic [NUM_RAILS-1:0] vreg_ack,
    input clk_code_t [NUM_CORES-1:0] clkgen_code,
    input logic [NUM_CORES-1:0] clkgen_req,
    input logic [NUM_CORES-1:0] clkgen_ack
);

  localparam int unsigned RAIL_CORES = NUM_CORES / NUM_RAILS;

  timer_t vreg_limit;
  timer_t clk_limit;

  // A timeout of 0 behaves as 1
  assign vreg_limit = (vreg_timeout == '0) ? timer_t'(1) : vreg_timeout;
  assign clk_limit  = (clk_timeout == '0) ? timer_t'(1) : clk_timeout;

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

    // The rail floor covers the core ceiling
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_running[RAIL] |-> (op_vmin[ceiling[core]] <= vfloor[RAIL]));
  end

endmodule

bind msk_opp_sequencer msk_opp_sequencer_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_go(init_go),
    .op_vmin(cfg.op_vmin),
    .vreg_timeout(cfg.vreg_timeout),
    .clk_timeout(cfg.clk_timeout),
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
    .vreg_code(vreg_code),
    .vreg_req(vreg_req),
    .vreg_ack(vreg_ack),
    .clkgen_code(clkgen_code),
    .clkgen_req(clkgen_req),
    .clkgen_ack(clkgen_ack)
);
