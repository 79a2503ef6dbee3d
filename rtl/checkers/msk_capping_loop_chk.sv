// Capping loop checker

module msk_capping_loop_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic loop_en,
    input logic start,
    input logic valid,
    input logic busy,
    input budget_t pkg_grant,
    input budget_t [NUM_RAILS-1:0] rail_budget,
    input power_t [NUM_CORES-1:0] thermal_budget,
    input budget_t [NUM_RAILS+NUM_CORES:0] integ,
    input budget_t pkg_max,
    input budget_t rail_max,
    input power_t core_max,
    input logic pkg_issue,
    input logic trim_due,
    input logic hybrid,
    input budget_t pkg_limit,
    input budget_t pkg_trim,
    input budget_t pkg_setpoint,
    input logic fresh,
    input logic out_valid,
    input logic [$clog2(1+NUM_RAILS+NUM_CORES)-1:0] out_scope
);

  localparam int unsigned NUM_SCOPES = 1 + NUM_RAILS + NUM_CORES;
  localparam int unsigned LATENCY = NUM_SCOPES + 10;
  localparam int unsigned TRIM_DELAY = $clog2(NUM_RAILS) + 4;

  logic [15:0] since_start;

  // Count cycles since the last period start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= '1;
    end else if (start) begin
      since_start <= 16'd1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  // Period and result timing
  period_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !loop_en)
    start |=> !start [* PERIOD_CYCLES - 1] ##1 start);

  valid_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n || !loop_en) start |-> ##LATENCY valid);

  valid_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> since_start == 16'(LATENCY));

  valid_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) valid |=> !valid);

  idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !loop_en |-> !start && !valid);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Package issued last, after its set point is ready
  pkg_issued_last :
  assert property (@(posedge clk) disable iff (!rst_n) pkg_issue |-> since_start == 16'(NUM_SCOPES));

  trim_due_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) trim_due |-> since_start == 16'(TRIM_DELAY));

  setpoint_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n) pkg_issue |-> since_start > 16'(TRIM_DELAY));

  // Set point and trim add up to the latched limit
  setpoint_plus_trim :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkg_issue |-> ({1'b0, pkg_setpoint} + {1'b0, pkg_trim}) == {1'b0, pkg_limit});

  trim_only_hybrid :
  assert property (@(posedge clk) disable iff (!rst_n) pkg_issue && !hybrid |-> pkg_trim == '0);

  trim_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      pkg_trim
  ) |-> $past(
      trim_due
  ) || $past(
      !loop_en
  ));

  trim_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      !loop_en
  ) |-> pkg_trim == '0);

  // Results and integrators inside their ranges
  pkg_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid |-> pkg_grant <= pkg_max && integ[0] <= pkg_max);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    rail_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> rail_budget[r] <= rail_max && integ[1+r] <= rail_max);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    core_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> thermal_budget[c] <= core_max && integ[1+NUM_RAILS+c] <= BUDGET_W'(core_max));
  end


  // Scopes whose history was written since reset, and whether a period started
  logic [NUM_SCOPES-1:0] written;
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      started <= 1'b0;
    end else begin
      if (out_valid) written[out_scope] <= 1'b1;
      if (start) started <= 1'b1;
    end
  end

  // History read only after the first period wrote every scope
  history_written_before_use :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh |-> written == '1);

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> started);

endmodule

bind msk_capping_loop msk_capping_loop_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS)
) u_capping_loop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .loop_en(loop_en),
    .start(start),
    .valid(valid_q && loop_en),
    .busy(busy_q),
    .pkg_grant(pkg_grant_q),
    .rail_budget(rail_budget_q),
    .thermal_budget(thermal_budget_q),
    .integ(integ_q),
    .pkg_max(snap_pkg_max),
    .rail_max(snap_rail_max),
    .core_max(snap_core_max),
    .pkg_issue(busy_q && (issue_q == PKG_SCOPE)),
    .trim_due(trim_due_q[TRIM_DELAY-1]),
    .hybrid(snap_hybrid),
    .pkg_limit(snap_pkg_limit),
    .pkg_trim(pkg_trim_q),
    .pkg_setpoint(pkg_setpoint_q),
    .fresh(fresh_q),
    .out_valid(out_valid),
    .out_scope(out_scope)
);
