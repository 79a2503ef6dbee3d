// Rail circuits and droop sensors

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_rail_plant
  import msk_pkg::*;
  import msk_tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8
) (
    input logic clk,
    input int unsigned rail_voltage[NUM_RAILS],
    input real core_power[NUM_CORES],
    output logic [NUM_CORES*DROOP_W-1:0] droop_code
);

  // Loop bounds held in variables, so that the simulator keeps the loops rolled
  int unsigned core_count = NUM_CORES;

  // One-cycle solution of the circuit, loaded from the prepared rail file
  real phi[4];
  real load_gain[2];
  real set_gain[2];
  bit loaded;

  // Settings, changed by the tests
  bit drive_sensors;
  real mv_per_code;
  bit override_on[NUM_CORES];
  int unsigned override_code[NUM_CORES];

  // State in volts and amperes
  real node_volts[NUM_RAILS];
  real coil_amps[NUM_RAILS];
  real load_amps[NUM_RAILS];
  real depth_mv[NUM_RAILS];
  real deepest_mv[NUM_RAILS];
  int unsigned sensed_code[NUM_RAILS];
  int unsigned highest_code;
  bit settled;

  initial begin
    droop_code = '0;
    loaded = 1'b0;
    settled = 1'b0;
    drive_sensors = 1'b0;
    mv_per_code = DROOP_MV_PER_CODE;
    highest_code = 0;
    for (int c = 0; c < core_count; c++) begin
      override_on[c]   = 1'b0;
      override_code[c] = 0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      node_volts[r] = 0.0;
      coil_amps[r] = 0.0;
      load_amps[r] = 0.0;
      depth_mv[r] = 0.0;
      deepest_mv[r] = 0.0;
      sensed_code[r] = 0;
    end
  end

  // Take the one-cycle discretization of the circuit
  function automatic void set_circuit(real cycle_terms[8]);
    for (int i = 0; i < 4; i++) phi[i] = cycle_terms[i];
    load_gain[0] = cycle_terms[4];
    load_gain[1] = cycle_terms[5];
    set_gain[0] = cycle_terms[6];
    set_gain[1] = cycle_terms[7];
    loaded = 1'b1;
  endfunction

  // Clear the deepest droop seen on every rail
  function automatic void clear_deepest();
    for (int r = 0; r < NUM_RAILS; r++) deepest_mv[r] = 0.0;
    highest_code = 0;
  endfunction

  // Give a core a sensor code of its own, or hand it back to its rail
  function automatic void set_override(int unsigned core, bit on, int unsigned code = 0);
    override_on[core]   = on;
    override_code[core] = code;
  endfunction

  function automatic void release_overrides();
    for (int c = 0; c < core_count; c++) override_on[c] = 1'b0;
  endfunction

  // Step every rail by one cycle and refresh the sensor codes
  always @(negedge clk) begin
    real set_volts;
    real next_volts;
    real divisor;
    int  code;

    for (int r = 0; r < NUM_RAILS; r++) begin
      set_volts = real'(rail_voltage[r]) * 25.0e-6;

      // Start at rest on the first cycle
      if (!settled) begin
        node_volts[r] = set_volts;
        coil_amps[r]  = 0.0;
      end

      // Sum the current that the rail's cores draw at the node voltage
      divisor = (node_volts[r] > 0.2) ? node_volts[r] : 0.2;
      load_amps[r] = 0.0;
      for (int c = 8 * r; c < 8 * r + 8 && c < NUM_CORES; c++) begin
        load_amps[r] += core_power[c] / divisor;
      end

      // Advance the exact one-cycle solution
      if (loaded) begin
        next_volts = phi[0] * node_volts[r] + phi[1] * coil_amps[r] + load_gain[0] * load_amps[r] +
            set_gain[0] * set_volts;
        coil_amps[r] = phi[2] * node_volts[r] + phi[3] * coil_amps[r] +
            load_gain[1] * load_amps[r] + set_gain[1] * set_volts;
        node_volts[r] = next_volts;
      end else begin
        node_volts[r] = set_volts;
      end

      // Turn the depth below the regulator output into a sensor code
      depth_mv[r] = (set_volts - node_volts[r]) * 1000.0;
      if (depth_mv[r] > deepest_mv[r]) deepest_mv[r] = depth_mv[r];
      code = (depth_mv[r] <= 0.0) ? 0 : int'($floor(depth_mv[r] / mv_per_code));
      if (code > 15) code = 15;
      sensed_code[r] = code;
    end
    settled = 1'b1;

    for (int c = 0; c < core_count; c++) begin
      if (override_on[c]) code = override_code[c];
      else if (drive_sensors) code = sensed_code[c/8];
      else code = 0;
      if (drive_sensors && !override_on[c] && code > highest_code) highest_code = code;
      droop_code[c*DROOP_W+:DROOP_W] = DROOP_W'(code);
    end
  end

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
