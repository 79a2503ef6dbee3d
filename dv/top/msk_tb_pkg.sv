// Top-level testbench settings

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package msk_tb_pkg;
  import msk_pkg::*;

  // Device timing, in PMU cycles
  localparam int unsigned VREG_ACK_LATENCY = 20;
  localparam int unsigned VREG_DROP_LATENCY = 3;
  localparam int unsigned VREG_SLEW_Q8 = 8 << 8;
  localparam int unsigned CLKGEN_RELOCK = 50;
  localparam int unsigned CLKGEN_DROP_LATENCY = 3;
  localparam int unsigned LATE_ACK_DELAY = 600;

  // Sequencer settings programmed by every test
  localparam int unsigned SEQ_SETTLE = 32;
  localparam int unsigned SEQ_VREG_TIMEOUT = 300;
  localparam int unsigned SEQ_CLK_TIMEOUT = 300;

  // Thermal plant
  localparam real AMBIENT_C = 45.0;
  localparam real THERMAL_RES_C_PER_W = 3.0;
  localparam real THERMAL_TAU_CYCLES = 30000.0;
  localparam int unsigned SENSOR_PERIOD = 128;

  // Droop sensors, millivolts below the regulator output per code
  localparam real DROOP_MV_PER_CODE = 4.0;

  // Watchdog default
  localparam longint unsigned WATCHDOG_CYCLES = 400000;

  // Error tally of the whole testbench
  int unsigned error_count = 0;
  int unsigned error_limit = 30;

  // Report one failure and stop once the limit is reached
  function automatic void report_error(string text);
    error_count++;
    $display("ERROR: %s", text);
    if (error_count >= error_limit) begin
      $display("TEST FAILED (error limit reached)");
      $fatal(1, "too many errors");
    end
  endfunction

  // Device fault modes
  typedef enum int {
    DEV_NORMAL,
    DEV_NEVER_ACK,
    DEV_LATE_ACK,
    DEV_STRAY_ACK,
    DEV_STUCK_ACK
  } dev_mode_e;

  // Op-point table, loaded from the characterization set at start
  int unsigned freq_table[NUM_LEVELS] = '{
      4096,
      6144,
      8192,
      11264,
      14336,
      17408,
      20480,
      24576,
      28672,
      32768,
      36864,
      40960,
      46080,
      51200,
      56320,
      61440
  };
  int unsigned vmin_table[NUM_LEVELS] = '{
      100,
      106,
      112,
      120,
      128,
      136,
      144,
      152,
      160,
      168,
      176,
      184,
      194,
      204,
      216,
      230
  };

  // Core clocks per PMU cycle at a level, UQ4.12
  function automatic int unsigned level_freq_q12(int unsigned level);
    return freq_table[level];
  endfunction

  // Minimum regulator code of a level
  function automatic int unsigned level_vmin(int unsigned level);
    return vmin_table[level];
  endfunction

  // Clock-generator code of a level
  function automatic int unsigned level_clk_code(int unsigned level);
    return 8'h21 + 8'd3 * level;
  endfunction

  // Find the level of a clock-generator code, -1 when unknown
  function automatic int clk_code_level(int unsigned code);
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (level_clk_code(level) == code) return level;
    end
    return -1;
  endfunction

  // Convert between temperature codes and degrees
  function automatic real temp_code_to_c(int unsigned code);
    return real'(code) * 0.25 - 40.0;
  endfunction

  function automatic int unsigned temp_c_to_code(real celsius);
    real code;
    code = (celsius + 40.0) * 4.0;
    if (code < 0.0) return 0;
    if (code > 1023.0) return 1023;
    return int'($floor(code));
  endfunction

endpackage

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
