// Capping loop history proof harness

module msk_cap_history_formal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2
) (
    input logic clk,
    input logic rst_n,

    // Free configuration and measurements
    input logic loop_en,
    input budget_t pkg_limit,
    input rail_current_t [NUM_RAILS-1:0] rail_limit,
    input temp_t therm_limit,
    input gain_t [5:0] gains,
    input budget_t pkg_max,
    input budget_t rail_max,
    input power_t core_max,
    input pkg_power_t pkg_power,
    input rail_current_t [NUM_RAILS-1:0] rail_current,
    input temp_t [NUM_CORES-1:0] temps,
    input logic pkg_floored,
    input logic [NUM_RAILS-1:0] rail_floored,
    input logic [NUM_CORES-1:0] thermal_floored,
    input logic pkg_saturated,
    input logic [NUM_RAILS-1:0] rail_saturated,
    input logic [NUM_CORES-1:0] thermal_saturated,
    input logic pkg_moves_used,
    input logic [NUM_RAILS-1:0] rail_moves_used,
    input logic [NUM_CORES-1:0] thermal_moves_used,
    input budget_t pkg_priced,
    input budget_t [NUM_RAILS-1:0] rail_priced,
    input power_t [NUM_CORES-1:0] thermal_priced,
    input logic pred_valid,
    input logic signed [PKG_POWER_W:0] pkg_pred_delta,
    input logic [NUM_RAILS-1:0][RAIL_CURRENT_W:0] rail_pred_delta,
    input policy_e policy,
    input gain_t pol_gain,
    input vrail_t pol_guard,
    input vdiff_t [NUM_RAILS-1:0] margins
);

  localparam int unsigned NUM_SCOPES = 1 + NUM_RAILS + NUM_CORES;

  msk_cfg_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) cfg ();

  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();

  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp ();

  msk_budget_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) budget ();

  msk_status_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) status ();

  msk_railstate_if #(.NUM_RAILS(NUM_RAILS)) rail ();

  // Drive the inputs the loop reads
  assign cfg.loop_en = loop_en;
  assign cfg.pkg_limit = pkg_limit;
  assign cfg.rail_limit = rail_limit;
  assign cfg.therm_limit = therm_limit;
  assign cfg.kp_pkg = gains[0];
  assign cfg.ki_pkg = gains[1];
  assign cfg.kp_rail = gains[2];
  assign cfg.ki_rail = gains[3];
  assign cfg.kp_therm = gains[4];
  assign cfg.ki_therm = gains[5];
  assign cfg.pkg_max = pkg_max;
  assign cfg.rail_max = rail_max;
  assign cfg.core_max = core_max;
  assign cfg.policy = policy;
  assign cfg.pol_gain = pol_gain;
  assign cfg.pol_guard = pol_guard;
  assign rail.margin = margins;
  assign est.pkg_power = pkg_power;
  assign est.rail_current = rail_current;
  assign temp.temp = temps;
  assign budget.pkg_floored = pkg_floored;
  assign budget.rail_floored = rail_floored;
  assign budget.thermal_floored = thermal_floored;
  assign budget.pkg_saturated = pkg_saturated;
  assign budget.rail_saturated = rail_saturated;
  assign budget.thermal_saturated = thermal_saturated;
  assign budget.pkg_moves_used = pkg_moves_used;
  assign budget.rail_moves_used = rail_moves_used;
  assign budget.thermal_moves_used = thermal_moves_used;
  assign budget.pkg_priced = pkg_priced;
  assign budget.pred_valid = pred_valid;
  assign budget.pkg_pred_delta = pkg_pred_delta;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_pred_delta[r] = rail_pred_delta[r];
    for (int r = 0; r < NUM_RAILS; r++) budget.rail_priced[r] = rail_priced[r];
    for (int c = 0; c < NUM_CORES; c++) budget.thermal_priced[c] = thermal_priced[c];
  end

  msk_capping_loop #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .temp(temp),
      .budget(budget),
      .rail(rail),
      .status(status)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Record which history registers were written and whether a period started
  logic [NUM_SCOPES-1:0] written_q;
  logic started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (u_dut.out_valid) written_q[u_dut.out_scope] <= 1'b1;
      if (u_dut.start) started_q <= 1'b1;
    end
  end

  // The history is read only after the first period wrote every scope
  always_comb begin
    if (rst_n && !init_q) begin
      if (!u_dut.fresh_q) assert (written_q == '1);
      if (u_dut.busy_q) assert (started_q);
    end
  end

endmodule
