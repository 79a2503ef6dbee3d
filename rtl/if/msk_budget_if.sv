// Capping budgets, allocator flags and predictor terms

interface msk_budget_if #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
);
  import msk_pkg::*;

  // Capping result
  logic valid;
  budget_t pkg_grant;
  budget_t [NUM_RAILS-1:0] rail_budget;
  power_t [NUM_CORES-1:0] thermal_budget;

  // Allocation flags back to the controllers
  logic pkg_floored;
  logic [NUM_RAILS-1:0] rail_floored;
  logic [NUM_CORES-1:0] thermal_floored;
  logic pkg_saturated;
  logic [NUM_RAILS-1:0] rail_saturated;
  logic [NUM_CORES-1:0] thermal_saturated;
  // Power and Gradient moved every core the scope's budget let through
  logic pkg_moves_used;
  logic [NUM_RAILS-1:0] rail_moves_used;
  logic [NUM_CORES-1:0] thermal_moves_used;

  // Priced sums of the allocation, for the integrator clamp
  budget_t pkg_priced;
  budget_t rail_priced[NUM_RAILS];
  power_t thermal_priced[NUM_CORES];

  // Predicted change from the window's levels to the committed targets
  logic pred_valid;
  logic signed [PKG_POWER_W:0] pkg_pred_delta;
  logic signed [RAIL_CURRENT_W:0] rail_pred_delta[NUM_RAILS];

  // Predictor terms the capping loop latched for the period in flight
  logic signed [PKG_POWER_W:0] pkg_used_delta;
  logic signed [RAIL_CURRENT_W:0] rail_used_delta[NUM_RAILS];

  // Hybrid set-point trim of the period in flight
  budget_t pkg_trim;

  modport capping(
      output valid,
      output pkg_grant,
      output rail_budget,
      output thermal_budget,
      input pkg_floored,
      input rail_floored,
      input thermal_floored,
      input pkg_saturated,
      input rail_saturated,
      input thermal_saturated,
      input pkg_moves_used,
      input rail_moves_used,
      input thermal_moves_used,
      input pkg_priced,
      input rail_priced,
      input thermal_priced,
      input pred_valid,
      input pkg_pred_delta,
      input rail_pred_delta,
      output pkg_used_delta,
      output rail_used_delta,
      output pkg_trim
  );

  modport allocator(
      input valid,
      input pkg_grant,
      input rail_budget,
      input thermal_budget,
      output pkg_floored,
      output rail_floored,
      output thermal_floored,
      output pkg_saturated,
      output rail_saturated,
      output thermal_saturated,
      output pkg_moves_used,
      output rail_moves_used,
      output thermal_moves_used,
      output pkg_priced,
      output rail_priced,
      output thermal_priced,
      output pred_valid,
      output pkg_pred_delta,
      output rail_pred_delta
  );

  modport monitor(
      input valid,
      input pkg_grant,
      input rail_budget,
      input thermal_budget,
      input pkg_floored,
      input rail_floored,
      input thermal_floored,
      input pkg_saturated,
      input rail_saturated,
      input thermal_saturated,
      input pkg_moves_used,
      input rail_moves_used,
      input thermal_moves_used,
      input pkg_priced,
      input rail_priced,
      input thermal_priced,
      input pred_valid,
      input pkg_pred_delta,
      input rail_pred_delta,
      input pkg_used_delta,
      input rail_used_delta,
      input pkg_trim
  );
endinterface
