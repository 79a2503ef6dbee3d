// Configuration from the register block

interface msk_cfg_if #(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
);
  import msk_pkg::*;

  // Global
  logic loop_en;
  logic loop_started;
  policy_e policy;
  level_t init_level;

  // Estimation tables, active bank
  coef_t [NUM_EVENTS-1:0] coef;
  freq_t [NUM_LEVELS-1:0] level_freq;
  leak_t [LEAK_ENTRIES-1:0] leak_grid;
  logic [RET_FRAC_W-1:0] ret_frac;

  // Thermal manager
  logic [FILT_SHIFT_W-1:0] filt_shift;
  temp_t trip_limit;
  level_t trip_level;
  temp_t crit_limit;
  level_t hot_level;
  timer_t hot_hold;

  // Capping loop
  budget_t pkg_limit;
  rail_current_t [NUM_RAILS-1:0] rail_limit;
  temp_t therm_limit;
  gain_t kp_pkg;
  gain_t ki_pkg;
  gain_t kp_rail;
  gain_t ki_rail;
  gain_t kp_therm;
  gain_t ki_therm;
  budget_t pkg_max;
  budget_t rail_max;
  power_t core_max;

  // Allocator
  activity_t wake_activity;
  activity_t min_activity;
  logic [POL_COUNT_W-1:0] pol_count;
  class_t [NUM_CORES-1:0] pol_class;
  gain_t pol_gain;
  logic [VRAIL_W-1:0] pol_guard;

  // Sequencer
  clk_code_t [NUM_LEVELS-1:0] op_clk_code;
  vcode_t [NUM_LEVELS-1:0] op_vmin;
  slew_t slew_step;
  timer_t settle;
  timer_t vreg_timeout;
  timer_t clk_timeout;
  level_t [NUM_CORES-1:0] sw_floor;
  level_t [NUM_CORES-1:0] sw_ceiling;
  logic [NUM_RAILS-1:0] vreg_fault_clr;
  logic [NUM_CORES-1:0] clk_fault_clr;

  // Rail model, coefficients as written by software
  logic rm_enable;
  logic rm_apply;
  rm_coef_t [NUM_RAILS-1:0][RM_TERMS-1:0] rm_coef;
  logic [RM_HORIZON_W-1:0] rm_horizon;

  // Droop response
  droop_t stretch_threshold;
  droop_t stretch_release;
  droop_t throttle_threshold;
  droop_t throttle_release;
  timer_t droop_persist;
  timer_t droop_release;

  // Ramp limiter
  logic [RAMP_CONC_W-1:0] ramp_concurrent;
  rail_current_t ramp_bucket;
  current_t ramp_refill;
  timer_t ramp_time;
  timer_t ramp_age;
  current_t [NUM_LEVELS-1:0] ramp_step;

  // Idle states
  timer_t idle_timeout;
  level_t wake_level;
  logic [NUM_CORES-1:0] idle_fault_clr;

  // Telemetry
  logic tel_snapshot;
  logic [TEL_SCALE_W-1:0] tel_scale;

  modport regs(
      output loop_en,
      output loop_started,
      output policy,
      output init_level,
      output coef,
      output level_freq,
      output leak_grid,
      output ret_frac,
      output filt_shift,
      output trip_limit,
      output trip_level,
      output crit_limit,
      output hot_level,
      output hot_hold,
      output pkg_limit,
      output rail_limit,
      output therm_limit,
      output kp_pkg,
      output ki_pkg,
      output kp_rail,
      output ki_rail,
      output kp_therm,
      output ki_therm,
      output pkg_max,
      output rail_max,
      output core_max,
      output wake_activity,
      output min_activity,
      output pol_count,
      output pol_class,
      output pol_gain,
      output pol_guard,
      output op_clk_code,
      output op_vmin,
      output slew_step,
      output settle,
      output vreg_timeout,
      output clk_timeout,
      output sw_floor,
      output sw_ceiling,
      output vreg_fault_clr,
      output clk_fault_clr,
      output rm_enable,
      output rm_apply,
      output rm_coef,
      output rm_horizon,
      output stretch_threshold,
      output stretch_release,
      output throttle_threshold,
      output throttle_release,
      output droop_persist,
      output droop_release,
      output ramp_concurrent,
      output ramp_bucket,
      output ramp_refill,
      output ramp_time,
      output ramp_age,
      output ramp_step,
      output idle_timeout,
      output wake_level,
      output idle_fault_clr,
      output tel_snapshot,
      output tel_scale
  );

  modport est(input coef, input level_freq, input leak_grid, input ret_frac);

  modport therm(
      input filt_shift,
      input trip_limit,
      input trip_level,
      input crit_limit,
      input hot_level,
      input hot_hold
  );

  modport cap(
      input loop_en,
      input policy,
      input pol_gain,
      input pol_guard,
      input pkg_limit,
      input rail_limit,
      input therm_limit,
      input kp_pkg,
      input ki_pkg,
      input kp_rail,
      input ki_rail,
      input kp_therm,
      input ki_therm,
      input pkg_max,
      input rail_max,
      input core_max
  );

  modport alloc(
      input loop_en,
      input policy,
      input level_freq,
      input leak_grid,
      input op_vmin,
      input wake_activity,
      input min_activity,
      input pol_count,
      input pol_class,
      input sw_floor,
      input sw_ceiling
  );

  modport seq(
      input loop_en,
      input init_level,
      input op_clk_code,
      input op_vmin,
      input slew_step,
      input settle,
      input vreg_timeout,
      input clk_timeout,
      input sw_floor,
      input sw_ceiling,
      input vreg_fault_clr,
      input clk_fault_clr
  );

  modport rail(input rm_enable, input rm_apply, input rm_coef, input rm_horizon, input op_vmin);

  modport droop(
      input stretch_threshold,
      input stretch_release,
      input throttle_threshold,
      input throttle_release,
      input droop_persist,
      input droop_release
  );

  modport ramp(
      input ramp_concurrent,
      input ramp_bucket,
      input ramp_refill,
      input ramp_time,
      input ramp_age,
      input ramp_step,
      input wake_level
  );

  modport idle(input loop_en, input idle_timeout, input wake_level, input idle_fault_clr);

  modport tel(input tel_snapshot, input tel_scale);
endinterface
