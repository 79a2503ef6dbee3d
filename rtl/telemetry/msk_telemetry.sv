// Telemetry

module msk_telemetry
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    // Narrower scale and counters are for proofs only
    parameter int unsigned SCALE_WIDTH = TEL_SCALE_W,
    parameter int unsigned ENERGY_INT_WIDTH = ENERGY_W,
    parameter int unsigned CYCLE_WIDTH = RES_W
) (
    input logic clk,
    input logic rst_n,
    msk_cfg_if.tel cfg,
    msk_est_if.consumer est,
    msk_idle_if.consumer idle,
    msk_target_if.consumer target,
    msk_temp_if.consumer temp,
    msk_droop_if.consumer droop,
    msk_rampstat_if.consumer ramp,
    msk_telread_if.tel read
);

  localparam int unsigned COUNTER_W = ENERGY_INT_WIDTH + ENERGY_FRAC_W;
  localparam int unsigned RESIDENCIES = 3;
  localparam int unsigned COUNTERS = RESIDENCIES + NUM_REASONS;

  // Counter order within a core
  localparam int unsigned C_ACTIVE = 0;
  localparam int unsigned C_CGATED = 1;
  localparam int unsigned C_PGATED = 2;
  localparam int unsigned C_REASON = RESIDENCIES;

  // Energy
  logic commit;
  logic [NUM_CORES-1:0][COUNTER_W-1:0] core_energy;
  logic [NUM_RAILS-1:0][COUNTER_W-1:0] rail_energy;
  logic [COUNTER_W-1:0] package_energy;
  logic [NUM_CORES-1:0][ENERGY_INT_WIDTH-1:0] core_energy_snapshot;
  logic [NUM_RAILS-1:0][ENERGY_INT_WIDTH-1:0] rail_energy_snapshot;
  logic [ENERGY_INT_WIDTH-1:0] package_energy_snapshot;

  msk_tel_energy #(
      .NUM_CORES  (NUM_CORES),
      .NUM_RAILS  (NUM_RAILS),
      .SCALE_WIDTH(SCALE_WIDTH),
      .INT_W      (ENERGY_INT_WIDTH)
  ) u_energy (
      .clk(clk),
      .rst_n(rst_n),
      .window_done(est.window_done),
      .power(est.power),
      .scale(cfg.tel_scale[SCALE_WIDTH-1:0]),
      .snapshot(cfg.tel_snapshot),
      .commit(commit),
      .core_energy(core_energy),
      .rail_energy(rail_energy),
      .package_energy(package_energy),
      .core_snapshot(core_energy_snapshot),
      .rail_snapshot(rail_energy_snapshot),
      .package_snapshot(package_energy_snapshot)
  );

  // What each cycle counter counts
  logic [NUM_CORES-1:0][COUNTERS-1:0] counting;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      counting[c][C_ACTIVE] = idle.state[c] == IDLE_ACTIVE;
      counting[c][C_CGATED] = (idle.state[c] == IDLE_CLOCK_GATED) ||
          (idle.state[c] == IDLE_TRANSITION);
      counting[c][C_PGATED] = idle.state[c] == IDLE_POWER_GATED;
      counting[c][C_REASON+int'(REASON_PKG)] = target.reason[c] == LIMIT_PACKAGE;
      counting[c][C_REASON+int'(REASON_RAIL)] = target.reason[c] == LIMIT_RAIL;
      counting[c][C_REASON+int'(REASON_THERM)] = target.reason[c] == LIMIT_THERMAL;
      counting[c][C_REASON+int'(REASON_DROOP)] = droop.active[c];
      counting[c][C_REASON+int'(REASON_HOT)] = temp.trip[c] || temp.ext_hot || temp.critical;
      counting[c][C_REASON+int'(REASON_RAMP)] = ramp.hold[c];
    end
  end

  // Residency and throttle-reason counters
  logic [NUM_CORES-1:0][COUNTERS-1:0][CYCLE_WIDTH-1:0] cycles;
  logic [NUM_CORES-1:0][COUNTERS-1:0][CYCLE_WIDTH-1:0] cycles_snapshot;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
      msk_tel_cycles #(
          .WIDTH(CYCLE_WIDTH)
      ) u_cycles (
          .clk(clk),
          .rst_n(rst_n),
          .count(counting[c][k]),
          .snapshot(cfg.tel_snapshot),
          .value(cycles[c][k]),
          .snapshot_value(cycles_snapshot[c][k])
      );
    end
  end

  // Snapshot reads
  msk_tel_read #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .INT_W(ENERGY_INT_WIDTH),
      .CYCLE_W(CYCLE_WIDTH),
      .COUNTERS(COUNTERS)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .start(read.start),
      .word(read.word),
      .core_energy(core_energy_snapshot),
      .rail_energy(rail_energy_snapshot),
      .package_energy(package_energy_snapshot),
      .cycles(cycles_snapshot),
      .valid(read.valid),
      .rdata(read.rdata)
  );

endmodule
