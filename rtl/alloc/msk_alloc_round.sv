// Allocator fill round charges

module msk_alloc_round
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W,
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W,
    localparam int unsigned DELTA_W = POWER_W + LOCAL_W + 1
) (
    input logic clk,
    input logic capture,
    input level_t level[NUM_CORES],
    input level_t ceil_level[NUM_CORES],
    input level_t rail_level[NUM_RAILS],
    input power_t price[NUM_CORES],
    input power_t price_up[NUM_CORES],
    input power_t price_volt[NUM_CORES],
    input power_t thermal[NUM_CORES],
    input logic [NUM_CORES-1:0] hot,
    input budget_t grant,
    input budget_t rail_budget[NUM_RAILS],
    input logic [PKG_SUM_W-1:0] price_total,
    input logic [RAIL_SUM_W-1:0] price_rail[NUM_RAILS],
    input logic [RAIL_SUM_W-1:0] step_lead[NUM_RAILS],
    input logic [CORE_W-1:0] rot,
    output power_t rise_volt[NUM_CORES],
    output logic [DELTA_W-1:0] delta[NUM_CORES],
    output logic [NUM_CORES-1:0] rail_accept,
    output logic [NUM_RAILS-1:0] rail_refused,
    output logic [NUM_CORES-1:0] heat_refused,
    output logic [NUM_CORES-1:0] accept,
    output logic [NUM_CORES-1:0] lift,
    output logic [NUM_CORES-1:0] payer,
    output logic [NUM_RAILS-1:0] lifted
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned SLACK_W = BUDGET_W + 1;

  // Compare each core's candidates
  power_t rise_up[NUM_CORES];
  power_t rise_follow[NUM_CORES];
  logic [NUM_CORES-1:0] below_ceiling;
  logic [NUM_CORES-1:0] rise_fits;
  logic [NUM_CORES-1:0] can_raise;
  logic [NUM_CORES-1:0] volt_fits;

  // Each rise is the difference where it is positive. The sign of the one
  // difference picks it, so no compare runs beside the subtract.
  localparam int unsigned DIFF_W = POWER_W + 1;

  logic [DIFF_W-1:0] diff_up[NUM_CORES];
  logic [DIFF_W-1:0] diff_volt[NUM_CORES];
  logic [DIFF_W-1:0] diff_follow[NUM_CORES];

  // The carries out of the modulo differences are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] diff_carry[NUM_CORES];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_rise
    msk_select_add #(
        .WIDTH(DIFF_W),
        .SEGMENTS(2)
    ) u_up (
        .left({1'b0, price_up[c]}),
        .right({1'b1, ~price[c]}),
        .carry_in(1'b1),
        .sum(diff_up[c]),
        .carry_out(diff_carry[c][0])
    );

    msk_select_add #(
        .WIDTH(DIFF_W),
        .SEGMENTS(2)
    ) u_volt (
        .left({1'b0, price_volt[c]}),
        .right({1'b1, ~price[c]}),
        .carry_in(1'b1),
        .sum(diff_volt[c]),
        .carry_out(diff_carry[c][1])
    );

    msk_select_add #(
        .WIDTH(DIFF_W),
        .SEGMENTS(2)
    ) u_follow (
        .left({1'b0, price_up[c]}),
        .right({1'b1, ~price_volt[c]}),
        .carry_in(1'b1),
        .sum(diff_follow[c]),
        .carry_out(diff_carry[c][2])
    );
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rise_up[c] <= diff_up[c][POWER_W] ? '0 : diff_up[c][POWER_W-1:0];
      rise_volt[c] <= diff_volt[c][POWER_W] ? '0 : diff_volt[c][POWER_W-1:0];
      rise_follow[c] <= diff_follow[c][POWER_W] ? '0 : diff_follow[c][POWER_W-1:0];
      below_ceiling[c] <= level[c] < ceil_level[c];
      rise_fits[c] <= price_up[c] <= thermal[c];
      lift[c] <= level[c] >= rail_level[c/PER_RAIL];
      volt_fits[c] <= (price_volt[c] <= thermal[c]) || hot[c];
    end
  end

  assign can_raise = below_ceiling & rise_fits;

  // Lift a rail only where no core can be raised below its voltage
  logic [NUM_RAILS-1:0] rail_free;
  logic [NUM_RAILS-1:0] rail_volt_fits;

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_free[r] <= |(can_raise[r*PER_RAIL+:PER_RAIL] & ~lift[r*PER_RAIL+:PER_RAIL]);
      rail_volt_fits[r] <= &volt_fits[r*PER_RAIL+:PER_RAIL];
    end
  end

  // Register the rail steps, which arrive one cycle ahead of the other sums,
  // and net each core's two rises, so that a payer's cost is one add of two
  // local registers when the trees settle.
  logic [RAIL_SUM_W-1:0] step_rail[NUM_RAILS];
  logic [DELTA_W-1:0] rise_net[NUM_CORES];

  always_ff @(posedge clk) begin
    step_rail <= step_lead;
    for (int c = 0; c < NUM_CORES; c++) begin
      rise_net[c] <= DELTA_W'(rise_up[c]) - DELTA_W'(rise_volt[c]);
    end
  end

  // Take the slack and the payers' costs once the trees settle
  logic signed [SLACK_W-1:0] rail_slack[NUM_RAILS];
  logic signed [SLACK_W-1:0] pkg_slack;
  logic [DELTA_W-1:0] payer_cost[NUM_CORES];
  logic [DELTA_W-1:0] payer_cost_next[NUM_CORES];

  // The carry out of the modulo sum is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CORES-1:0] payer_cost_carry;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_cost
    msk_select_add #(
        .WIDTH(DELTA_W),
        .SEGMENTS(2)
    ) u_add (
        .left(rise_net[c]),
        .right(DELTA_W'(step_rail[c/PER_RAIL])),
        .carry_in(1'b0),
        .sum(payer_cost_next[c]),
        .carry_out(payer_cost_carry[c])
    );
  end

  // Subtract the settled sums from the budgets in carry-select form, because
  // the sums arrive over long wires from the shared tree
  logic [SLACK_W-1:0] pkg_slack_next;
  logic [SLACK_W-1:0] rail_slack_next[NUM_RAILS];

  // The carries out of the modulo differences are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic pkg_slack_carry;
  logic [NUM_RAILS-1:0] rail_slack_carry;
  // verilator lint_on UNUSEDSIGNAL

  msk_select_add #(
      .WIDTH(SLACK_W),
      .SEGMENTS(3)
  ) u_pkg_slack (
      .left({1'b0, grant}),
      .right(~SLACK_W'(price_total)),
      .carry_in(1'b1),
      .sum(pkg_slack_next),
      .carry_out(pkg_slack_carry)
  );

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail_slack
    msk_select_add #(
        .WIDTH(SLACK_W),
        .SEGMENTS(3)
    ) u_add (
        .left({1'b0, rail_budget[r]}),
        .right(~SLACK_W'(price_rail[r])),
        .carry_in(1'b1),
        .sum(rail_slack_next[r]),
        .carry_out(rail_slack_carry[r])
    );
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      pkg_slack <= $signed(pkg_slack_next);
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_slack[r] <= $signed(rail_slack_next[r]);
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        payer_cost[c] <= payer_cost_next[c];
      end
      heat_refused <= below_ceiling & ~rise_fits;
    end
  end

  // The first eligible core of a lifting rail in rail order pays for the
  // voltage step of every core of the rail, and the rail's other lifting
  // cores follow at the new voltage.
  localparam int unsigned RAIL_IDX_W = (NUM_RAILS > 1) ? $clog2(NUM_RAILS) : 1;

  logic [NUM_CORES-1:0] eligible;
  logic [NUM_CORES-1:0] eligible_now;
  logic [NUM_CORES-1:0] payer_now;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (lift[c]) begin
        eligible_now[c] = can_raise[c] && rail_volt_fits[c/PER_RAIL] && !rail_free[c/PER_RAIL];
      end else begin
        eligible_now[c] = can_raise[c];
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic logic [LOCAL_W-1:0] first = '0;
      automatic logic seen = 1'b0;
      if (RAIL_IDX_W'(rot >> LOCAL_W) == RAIL_IDX_W'(r)) first = LOCAL_W'(rot);
      for (int i = 0; i < PER_RAIL; i++) begin
        automatic logic [LOCAL_W-1:0] j = first + LOCAL_W'(i);
        automatic logic [ CORE_W-1:0] c = CORE_W'(r * PER_RAIL + int'(j));
        payer_now[c] = eligible_now[c] && lift[c] && !seen;
        seen = seen || eligible_now[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    eligible <= eligible_now;
    payer <= payer_now;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (payer_now[c]) begin
        delta[c] <= payer_cost[c];
      end else if (lift[c]) begin
        delta[c] <= DELTA_W'(rise_follow[c]);
      end else begin
        delta[c] <= DELTA_W'(rise_up[c]);
      end
    end
  end

  msk_alloc_fill #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_fill (
      .clk(clk),
      .in_eligible(eligible),
      .in_delta(delta),
      .in_rail_slack(rail_slack),
      .in_pkg_slack(pkg_slack),
      .in_rot(rot),
      .rail_accept(rail_accept),
      .rail_refused(rail_refused),
      .accept(accept)
  );

  // Mark the rails whose voltage was lifted
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      lifted[r] = |(accept[r*PER_RAIL+:PER_RAIL] & payer[r*PER_RAIL+:PER_RAIL]);
    end
  end

endmodule
