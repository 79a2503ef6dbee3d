// Power and thermal plant

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_plant
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_RAILS  = 8,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input logic [NUM_CORES*NUM_EVENTS*ACT_W-1:0] core_activity,
    input int unsigned rail_voltage[NUM_RAILS],
    input logic [NUM_CORES-1:0] powered,
    output logic [NUM_CORES*TEMP_W-1:0] temp_code,
    output logic [NUM_CORES-1:0] temp_valid
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;
  int unsigned event_count = NUM_EVENTS;

  localparam real VREF_VOLTS = 0.8192;

  // Energy per event at Vref in watts per event per PMU cycle, loaded by the testbench
  real coef_watts[NUM_EVENTS];

  // Leakage law, p0 (V / v0)^n exp((T - t0) / ts), loaded by the testbench
  real leak_p0_watts;
  real leak_v0_volts;
  real leak_v_exponent;
  real leak_t0_c;
  real leak_t_scale_c;

  // Per-core state
  real core_power[NUM_CORES];
  real core_celsius[NUM_CORES];
  real sensor_offset_c[NUM_CORES];
  bit sensors_on;
  real package_power;

  // Sensors held at a fixed code, reported in every cycle
  logic [NUM_CORES-1:0] held;
  int unsigned held_code[NUM_CORES];

  // Die temperatures pinned at a value, so that a held sensor reads the truth
  logic [NUM_CORES-1:0] pinned;
  real pinned_c[NUM_CORES];

  initial begin
    leak_p0_watts = 0.35;
    leak_v0_volts = 0.8;
    leak_v_exponent = 2.6;
    leak_t0_c = 25.0;
    leak_t_scale_c = 45.0;
    sensors_on = 1'b1;
    held = '0;
    pinned = '0;
    package_power = 0.0;
    temp_code = '0;
    temp_valid = '0;
    for (int e = 0; e < event_count; e++) coef_watts[e] = 0.0;
    for (int c = 0; c < core_count; c++) begin
      core_power[c] = 0.0;
      core_celsius[c] = AMBIENT_C;
      sensor_offset_c[c] = 0.0;
      held_code[c] = 0;
      pinned_c[c] = AMBIENT_C;
    end
  end

  // True leakage of one core
  function automatic real leakage(real volts, real celsius);
    return leak_p0_watts * ((volts / leak_v0_volts) ** leak_v_exponent) *
        $exp((celsius - leak_t0_c) / leak_t_scale_c);
  endfunction

  longint unsigned cycle;
  initial cycle = 0;

  // Compute power and heat on the values the block samples at this edge
  always @(posedge clk) begin
    real volts;
    real scale;
    real dynamic;
    real total;
    total = 0.0;
    for (int c = 0; c < core_count; c++) begin
      volts   = real'(rail_voltage[c/8]) * 25.0e-6;
      scale   = (volts / VREF_VOLTS) * (volts / VREF_VOLTS);
      dynamic = 0.0;
      for (int e = 0; e < event_count; e++) begin
        dynamic += coef_watts[e] * real'(core_activity[(c*NUM_EVENTS+e)*ACT_W+:ACT_W]);
      end
      core_power[c] = dynamic * scale + (powered[c] ? leakage(volts, core_celsius[c]) : 0.0);
      total += core_power[c];
      if (pinned[c]) begin
        core_celsius[c] = pinned_c[c];
      end else begin
        core_celsius[c] += (AMBIENT_C + THERMAL_RES_C_PER_W * core_power[c] - core_celsius[c]) /
            THERMAL_TAU_CYCLES;
      end
    end
    package_power = total;
  end

  // Sample each sensor once per period, staggered by core
  always @(negedge clk) begin
    cycle++;
    for (int c = 0; c < core_count; c++) begin
      temp_valid[c] = held[c] || (sensors_on && ((cycle + c) % SENSOR_PERIOD == 0));
      if (held[c]) begin
        temp_code[c*TEMP_W+:TEMP_W] = TEMP_W'(held_code[c]);
      end else if (temp_valid[c]) begin
        temp_code[c*TEMP_W+:TEMP_W] = TEMP_W'(temp_c_to_code(core_celsius[c] + sensor_offset_c[c]));
      end
    end
  end

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
