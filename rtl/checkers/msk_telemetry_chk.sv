// Telemetry checker

module msk_telemetry_chk
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned COUNTER_W = ENERGY_W + ENERGY_FRAC_W,
    parameter int unsigned CYCLE_W = RES_W,
    parameter int unsigned COUNTERS = 3 + NUM_REASONS,
    parameter int unsigned COMMIT_DELAY = NUM_CORES / NUM_RAILS + 5,
    parameter int unsigned READ_LATENCY = 4,
    parameter int unsigned SCALE_WIDTH = TEL_SCALE_W
) (
    input logic clk,
    input logic rst_n,
    input logic window_done,
    input power_t [NUM_CORES-1:0] power,
    input logic [SCALE_WIDTH-1:0] scale,
    input logic snapshot,
    input logic commit,
    input logic [NUM_CORES-1:0][COUNTER_W-1:0] core_energy,
    input logic [NUM_RAILS-1:0][COUNTER_W-1:0] rail_energy,
    input logic [COUNTER_W-1:0] package_energy,
    input logic [NUM_CORES-1:0][COUNTER_W-ENERGY_FRAC_W-1:0] core_snapshot,
    input logic [NUM_RAILS-1:0][COUNTER_W-ENERGY_FRAC_W-1:0] rail_snapshot,
    input logic [COUNTER_W-ENERGY_FRAC_W-1:0] package_snapshot,
    input logic [NUM_CORES-1:0][COUNTERS-1:0] counting,
    input logic [NUM_CORES-1:0][COUNTERS-1:0][CYCLE_W-1:0] cycles,
    input logic [NUM_CORES-1:0][COUNTERS-1:0][CYCLE_W-1:0] cycles_snapshot,
    input logic read_start,
    input logic read_valid
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned RESIDENCIES = 3;
  localparam int unsigned GAP_W = $clog2(COMMIT_DELAY + 2);

  // The previous cycle was out of reset, so every copy below is valid
  logic live_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  // Cycles since reset, and since the last window_done
  logic [CYCLE_W-1:0] elapsed_q;
  logic [GAP_W-1:0] gap_q;
  logic [COMMIT_DELAY:1] window_q;
  logic [READ_LATENCY:1] start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed_q <= '0;
      gap_q <= GAP_W'(COMMIT_DELAY + 1);
      window_q <= '0;
      start_q <= '0;
    end else begin
      elapsed_q <= elapsed_q + CYCLE_W'(1);
      if (window_done) begin
        gap_q <= GAP_W'(1);
      end else if (gap_q <= GAP_W'(COMMIT_DELAY)) begin
        gap_q <= gap_q + GAP_W'(1);
      end
      window_q <= {window_q[COMMIT_DELAY-1:1], window_done};
      start_q  <= {start_q[READ_LATENCY-1:1], read_start};
    end
  end

  // Sums of the live energy counters, modulo 2^COUNTER_W
  logic [NUM_RAILS-1:0][COUNTER_W-1:0] core_sum;
  logic [COUNTER_W-1:0] rail_sum;

  always_comb begin
    rail_sum = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      core_sum[r] = '0;
      for (int c = r * PER_RAIL; c < (r + 1) * PER_RAIL; c++) begin
        core_sum[r] = core_sum[r] + core_energy[c];
      end
      rail_sum = rail_sum + rail_energy[r];
    end
  end

  // Windows and commits
  window_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> gap_q > GAP_W'(COMMIT_DELAY))
  else $error("window_done %0d cycles after the last one, the run in progress drops it", gap_q);

  commit_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) commit == window_q[COMMIT_DELAY])
  else $error("commit not %0d cycles after window_done", COMMIT_DELAY);

  package_is_sum_of_rails :
  assert property (@(posedge clk) disable iff (!rst_n) package_energy == rail_sum)
  else $error("package energy %0h differs from the rail sum %0h", package_energy, rail_sum);

  package_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
      commit
  ) |-> $stable(
      package_energy
  ));

  package_snapshot_exact :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
      snapshot
  ) |-> package_snapshot == package_energy[COUNTER_W-1:ENERGY_FRAC_W]);

  package_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
      snapshot
  ) |-> $stable(
      package_snapshot
  ));

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    rail_is_sum_of_cores :
    assert property (@(posedge clk) disable iff (!rst_n) rail_energy[r] == core_sum[r])
    else
      $error("rail %0d energy %0h differs from its core sum %0h", r, rail_energy[r], core_sum[r]);

    rail_only_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
        commit
    ) |-> $stable(
        rail_energy[r]
    ));

    rail_snapshot_exact :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
        snapshot
    ) |-> rail_snapshot[r] == rail_energy[r][COUNTER_W-1:ENERGY_FRAC_W]);

    rail_snapshot_held :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
        snapshot
    ) |-> $stable(
        rail_snapshot[r]
    ));
  end

  // Energy given to each core, taken at window_done
  logic [NUM_CORES-1:0][COUNTER_W-1:0] increment_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_q <= '0;
    end else if (window_done) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        increment_q[c] <= COUNTER_W'(power[c]) * COUNTER_W'(scale);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [CYCLE_W-1:0] residency;

    core_given_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
        commit
    ) |-> core_energy[c] == $past(
        core_energy[c] + increment_q[c]
    ))
    else $error("core %0d energy %0h lost part of its increment", c, core_energy[c]);

    assign residency = cycles[c][0] + cycles[c][1] + cycles[c][2];

    core_only_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
        commit
    ) |-> $stable(
        core_energy[c]
    ));

    core_snapshot_exact :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
        snapshot
    ) |-> core_snapshot[c] == core_energy[c][COUNTER_W-1:ENERGY_FRAC_W]);

    core_snapshot_held :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
        snapshot
    ) |-> $stable(
        core_snapshot[c]
    ));

    residency_is_elapsed :
    assert property (@(posedge clk) disable iff (!rst_n) residency == elapsed_q)
    else $error("core %0d residency sum %0d after %0d cycles", c, residency, elapsed_q);

    one_residency_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(counting[c][RESIDENCIES-1:0]));

    for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
      counts_each_cycle :
      assert property (@(posedge clk) disable iff (!rst_n) live_q |-> cycles[c][k] == $past(
          cycles[c][k]
      ) + CYCLE_W'($past(
          counting[c][k]
      )))
      else $error("core %0d counter %0d stepped wrongly to %0d", c, k, cycles[c][k]);

      cycles_snapshot_exact :
      assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
          snapshot
      ) |-> cycles_snapshot[c][k] == cycles[c][k]);

      cycles_snapshot_held :
      assert property (@(posedge clk) disable iff (!rst_n) live_q && !$past(
          snapshot
      ) |-> $stable(
          cycles_snapshot[c][k]
      ));
    end
  end

  // Read answers at the fixed latency
  read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid == start_q[READ_LATENCY])
  else $error("read valid not %0d cycles after start", READ_LATENCY);

endmodule

bind msk_telemetry msk_telemetry_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_RAILS(NUM_RAILS),
    .COUNTER_W(COUNTER_W),
    .CYCLE_W(CYCLE_WIDTH),
    .SCALE_WIDTH(SCALE_WIDTH)
) u_telemetry_chk (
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
    .package_snapshot(package_energy_snapshot),
    .counting(counting),
    .cycles(cycles),
    .cycles_snapshot(cycles_snapshot),
    .read_start(read.start),
    .read_valid(read.valid)
);
