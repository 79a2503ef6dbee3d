// Mudskipper-PMU shared definitions

package msk_pkg;

  // Build limits
  localparam int unsigned MAX_CORES = 64;
  localparam int unsigned MAX_RAILS = 8;
  localparam int unsigned MAX_EVENTS = 16;
  localparam int unsigned NUM_LANES = 8;

  // Levels
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned NUM_LEVELS = 16;
  localparam int unsigned TOP_LEVEL = NUM_LEVELS - 1;

  // Activity window
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned WINDOW_CYCLES = 1 << WINDOW_W;
  localparam int unsigned ACT_W = 4;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned POWERED_W = WINDOW_W + 1;

  // Control period
  localparam int unsigned PERIOD_CYCLES = 450;

  // Coefficients and estimate results, power in 2^-16 W, current in 2^-16 A
  localparam int unsigned COEF_W = 16;
  localparam int unsigned ACTIVITY_W = 24;
  localparam int unsigned POWER_W = 24;
  localparam int unsigned CURRENT_W = 24;
  localparam int unsigned POWER_FRAC = 16;
  localparam int unsigned RAIL_POWER_W = POWER_W + 3;
  localparam int unsigned RAIL_CURRENT_W = CURRENT_W + 3;
  localparam int unsigned PKG_POWER_W = POWER_W + 6;
  localparam int unsigned ENERGY_W = 64;

  // Voltage: regulator code at 5 mV, rail voltage at 25 uV
  localparam int unsigned VCODE_W = 8;
  localparam int unsigned VRAIL_W = 16;
  localparam int unsigned VRAIL_PER_VCODE = 200;
  localparam int unsigned VREF_VRAIL = 32768;

  // Window-average scale (V/Vref)^2 in UQ2.14, reciprocal voltage in UQ3.20 per volt
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_FRAC = 14;
  localparam int unsigned RECIP_W = 23;
  localparam int unsigned RECIP_FRAC = 20;
  localparam int unsigned RECIP_VMIN = 10000;
  localparam longint unsigned RECIP_DIVIDEND = 64'd41943040000;

  // Leakage grid: 9 x 9 points, entries in 2^-12 W
  localparam int unsigned LEAK_W = 16;
  localparam int unsigned LEAK_POINTS = 9;
  localparam int unsigned LEAK_ENTRIES = LEAK_POINTS * LEAK_POINTS;
  localparam int unsigned LEAK_VBASE = 32'h4000;
  localparam int unsigned LEAK_VTOP = 32'hBFFF;
  localparam int unsigned LEAK_VFRAC_W = 12;
  localparam int unsigned LEAK_TFRAC_W = 7;
  localparam int unsigned RET_FRAC_W = 8;

  // Temperature: 0.25 C per code, code 0 is -40 C
  localparam int unsigned TEMP_W = 10;
  localparam int unsigned TEMP_FILT_FRAC = 8;
  localparam int unsigned FILT_SHIFT_W = 3;

  // Per-level frequency table: core clocks per PMU cycle in UQ4.12, reciprocal in UQ1.15
  localparam int unsigned FREQ_W = 16;
  localparam int unsigned FREQ_FRAC = 12;
  localparam int unsigned FREQ_INV_FRAC = 15;

  // Devices
  localparam int unsigned CLK_CODE_W = 8;
  localparam int unsigned DROOP_W = 4;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned SLEW_W = 12;
  localparam int unsigned SLEW_FRAC = 8;

  // APB4
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // Capping loop
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned BUDGET_W = PKG_POWER_W;

  // Allocation policies
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned POL_COUNT_W = 6;
  localparam int unsigned KEY_W = POWER_W + 6;
  localparam int unsigned RANK_W = 6;
  localparam int unsigned DEMAND_RECIP_W = 17;
  localparam int unsigned DEMAND_SHIFT_W = 5;

  // Rail model: coefficients Q11.20, state voltage in 2^-12 rail codes, state current in 2^-20 A
  localparam int unsigned RM_TERMS = 10;
  localparam int unsigned RM_COEF_W = 32;
  localparam int unsigned RM_COEF_FRAC = 20;
  localparam int unsigned RM_STATE_W = 32;
  localparam int unsigned RM_VGUARD = 12;
  localparam int unsigned RM_STEP_CYCLES = 8;
  localparam int unsigned RM_HORIZON_W = 8;
  localparam int unsigned VDIFF_W = VRAIL_W + 1;

  // Ramp limiter
  localparam int unsigned RAMP_CONC_W = 4;
  localparam int unsigned RAMP_WAIT_W = 5;

  // Droop response
  localparam int unsigned ESCALATION_W = 8;

  // Telemetry: energy in counter units with a carried fraction, cycle counters
  localparam int unsigned ENERGY_FRAC_W = 16;
  localparam int unsigned TEL_SCALE_W = 32;
  localparam int unsigned TEL_SCALE_FRAC = 16;
  localparam int unsigned RES_W = 48;
  localparam int unsigned NUM_REASONS = 6;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [ACT_W-1:0] act_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COEF_W-1:0] coef_t;
  typedef logic [ACTIVITY_W-1:0] activity_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [CURRENT_W-1:0] current_t;
  typedef logic [RAIL_POWER_W-1:0] rail_power_t;
  typedef logic [RAIL_CURRENT_W-1:0] rail_current_t;
  typedef logic [PKG_POWER_W-1:0] pkg_power_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [VCODE_W-1:0] vcode_t;
  typedef logic [VRAIL_W-1:0] vrail_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [LEAK_W-1:0] leak_t;
  typedef logic [TEMP_W-1:0] temp_t;
  typedef logic [FREQ_W-1:0] freq_t;
  typedef logic [CLK_CODE_W-1:0] clk_code_t;
  typedef logic [DROOP_W-1:0] droop_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [SLEW_W-1:0] slew_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [RM_COEF_W-1:0] rm_coef_t;
  typedef logic [VDIFF_W-1:0] vdiff_t;

  // Rail model coefficient terms in register order: state transition, load, set point, set-point slope
  typedef enum logic [3:0] {
    RM_A11 = 4'd0,
    RM_A12 = 4'd1,
    RM_A21 = 4'd2,
    RM_A22 = 4'd3,
    RM_B1 = 4'd4,
    RM_B2 = 4'd5,
    RM_C1 = 4'd6,
    RM_C2 = 4'd7,
    RM_D1 = 4'd8,
    RM_D2 = 4'd9
  } rm_term_e;

  // Throttle reasons counted by telemetry
  typedef enum logic [2:0] {
    REASON_PKG = 3'd0,
    REASON_RAIL = 3'd1,
    REASON_THERM = 3'd2,
    REASON_DROOP = 3'd3,
    REASON_HOT = 3'd4,
    REASON_RAMP = 3'd5
  } reason_e;

  // Allocation policies
  typedef enum logic [2:0] {
    POLICY_EQUAL = 3'd0,
    POLICY_PRIORITY = 3'd1,
    POLICY_POWER = 3'd2,
    POLICY_GRADIENT = 3'd3,
    POLICY_DEMAND = 3'd4,
    POLICY_HYBRID = 3'd5
  } policy_e;

  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [RANK_W-1:0] rank_t;

  // Demand bank entry of one core
  typedef struct packed {
    power_t demand;
    power_t hold;
    power_t raise;
    power_t saving;
    class_t class_id;
    key_t equal_key;
    key_t priority_key;
    key_t rail_key;
    key_t power_key;
    key_t gradient_key;
    key_t power_cut_key;
    key_t gradient_cut_key;
    rank_t power_rank;
    rank_t power_cut_rank;
    rank_t gradient_rank;
    rank_t gradient_cut_rank;
    logic can_raise;
    logic can_cut;
  } demand_entry_t;

  // Binding limit of a core's allocation
  typedef enum logic [2:0] {
    LIMIT_NONE = 3'd0,
    LIMIT_PACKAGE = 3'd1,
    LIMIT_RAIL = 3'd2,
    LIMIT_THERMAL = 3'd3,
    LIMIT_FLOOR = 3'd4
  } limit_e;

  // Idle state of a core
  typedef enum logic [1:0] {
    IDLE_ACTIVE = 2'd0,
    IDLE_CLOCK_GATED = 2'd1,
    IDLE_POWER_GATED = 2'd2,
    IDLE_TRANSITION = 2'd3
  } idle_state_e;

endpackage
