// Telemetry energy proof harness

module msk_tel_energy_formal
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16,
    parameter int unsigned NUM_RAILS = 2,
    parameter int unsigned SCALE_WIDTH = TEL_SCALE_W,
    parameter int unsigned ENERGY_INT_WIDTH = ENERGY_W,
    parameter int unsigned CYCLE_WIDTH = 2
) (
    input logic clk,

    // Free inputs of the block
    input logic rst_n,
    input logic window_done,
    input power_t [NUM_CORES-1:0] power,
    input logic [TEL_SCALE_W-1:0] scale,
    input logic snapshot
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned COUNTER_W = ENERGY_INT_WIDTH + ENERGY_FRAC_W;
  localparam int unsigned COMMIT_DELAY = PER_RAIL + 5;
  localparam int unsigned SINCE_W = $clog2(COMMIT_DELAY + 1);
  localparam int unsigned POWER_PART_W = 12;
  localparam int unsigned SCALE_PART_W = 8;
  localparam int unsigned PRODUCTS = ((POWER_W + POWER_PART_W - 1) / POWER_PART_W) *
      ((SCALE_WIDTH + SCALE_PART_W - 1) / SCALE_PART_W);

  typedef logic [COUNTER_W-1:0] count_t;
  typedef logic [ENERGY_INT_WIDTH-1:0] whole_t;

  msk_cfg_if #(
      .NUM_CORES (NUM_CORES),
      .NUM_RAILS (NUM_RAILS),
      .NUM_EVENTS(8)
  ) cfg ();
  msk_est_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) est ();
  msk_idle_if #(.NUM_CORES(NUM_CORES)) idle ();
  msk_target_if #(.NUM_CORES(NUM_CORES)) target ();
  msk_temp_if #(.NUM_CORES(NUM_CORES)) temp ();
  msk_droop_if #(.NUM_CORES(NUM_CORES)) droop ();
  msk_rampstat_if #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS)
  ) ramp ();
  msk_telread_if read ();

  assign cfg.tel_snapshot = snapshot;
  assign cfg.tel_scale = scale;
  assign est.window_done = window_done;
  assign est.power = power;
  assign idle.state = '{default: IDLE_ACTIVE};
  assign target.reason = '{default: LIMIT_NONE};
  assign temp.trip = '0;
  assign temp.ext_hot = 1'b0;
  assign temp.critical = 1'b0;
  assign droop.active = '0;
  assign ramp.hold = '0;
  assign read.start = 1'b0;
  assign read.word = '0;

  msk_telemetry #(
      .NUM_CORES(NUM_CORES),
      .NUM_RAILS(NUM_RAILS),
      .SCALE_WIDTH(SCALE_WIDTH),
      .ENERGY_INT_WIDTH(ENERGY_INT_WIDTH),
      .CYCLE_WIDTH(CYCLE_WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .est(est),
      .idle(idle),
      .target(target),
      .temp(temp),
      .droop(droop),
      .ramp(ramp),
      .read(read)
  );

  // Start in reset
  logic first = 1'b1;
  power_t [NUM_CORES-1:0] power_q;

  always_ff @(posedge clk) begin
    first   <= 1'b0;
    power_q <= power;
  end

  always_comb begin
    if (first) assume (!rst_n);
  end

  // Windows as the estimator gives them: the bank changes only with
  // window_done, and a window lasts longer than a run
  logic [SINCE_W-1:0] since_q;
  logic taken;
  logic commit_due;

  assign taken = rst_n && window_done;
  assign commit_due = since_q == SINCE_W'(COMMIT_DELAY);

  always_comb begin
    if (!first && !window_done) assume (power == power_q);
    if (window_done) assume (since_q == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (taken) begin
      since_q <= SINCE_W'(1);
    end else if (since_q != '0) begin
      since_q <= commit_due ? '0 : since_q + SINCE_W'(1);
    end
  end

  // Sum every increment given to each core, and copy the sums at each snapshot
  count_t [NUM_CORES-1:0] increment_q;
  count_t [NUM_CORES-1:0] given_q;
  count_t [NUM_CORES-1:0] given_next;
  whole_t [NUM_CORES-1:0] core_copy_q;
  whole_t [NUM_RAILS-1:0] rail_copy_q;
  whole_t package_copy_q;
  count_t [NUM_RAILS-1:0] rail_given;
  count_t package_given;

  always_comb begin
    package_given = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_given[r] = '0;
      for (int c = r * PER_RAIL; c < (r + 1) * PER_RAIL; c++) begin
        given_next[c] = commit_due ? given_q[c] + increment_q[c] : given_q[c];
        rail_given[r] = rail_given[r] + given_next[c];
      end
      package_given = package_given + rail_given[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_q <= '0;
      given_q <= '0;
      core_copy_q <= '0;
      rail_copy_q <= '0;
      package_copy_q <= '0;
    end else begin
      if (taken) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          increment_q[c] <= count_t'(power[c]) * count_t'(scale[SCALE_WIDTH-1:0]);
        end
      end
      given_q <= given_next;
      if (snapshot) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          core_copy_q[c] <= given_next[c][COUNTER_W-1:ENERGY_FRAC_W];
        end
        for (int r = 0; r < NUM_RAILS; r++) begin
          rail_copy_q[r] <= rail_given[r][COUNTER_W-1:ENERGY_FRAC_W];
        end
        package_copy_q <= package_given[COUNTER_W-1:ENERGY_FRAC_W];
      end
    end
  end

  // Stage invariants, which split the proof into one pipeline step at a time.
  // In phase s of a run, lane r holds core r*8+s-2 in its select stage, s-3
  // in its multiply stage, s-4 in its trees and s-5 in its final add.
  logic [SCALE_WIDTH-1:0] scale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (taken) begin
      scale_q <= scale[SCALE_WIDTH-1:0];
    end
  end

  function automatic logic in_phase(input logic [SINCE_W-1:0] phase, input int unsigned first_phase,
                                    input int unsigned last_phase);
    return (32'(phase) >= first_phase) && (32'(phase) <= last_phase);
  endfunction

  logic run_ok;

  always_comb begin
    run_ok = u_dut.u_energy.phase_q == since_q;
    run_ok &= since_q == '0 || u_dut.u_energy.scale_q == scale_q;
    for (int c = 0; c < NUM_CORES; c++) begin
      run_ok &= since_q == '0 || increment_q[c] == count_t'(power[c]) * count_t'(scale_q);
    end
  end

  // Sums in the order the lanes form them
  count_t [NUM_RAILS-1:0][PER_RAIL:0] prefix;
  count_t total;

  always_comb begin
    total = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      prefix[r][0] = '0;
      for (int k = 0; k < PER_RAIL; k++) prefix[r][k+1] = prefix[r][k] + increment_q[r*PER_RAIL+k];
      total = total + prefix[r][PER_RAIL];
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lane_ok
    logic   lane_ok;
    count_t rail_increment;

    always_comb begin
      automatic int unsigned s = 32'(since_q);
      automatic count_t gathered = prefix[r][PER_RAIL];
      automatic count_t products = '0;
      rail_increment = prefix[r][PER_RAIL];
      for (int k = 0; k < PER_RAIL; k++) begin
        if (s == k + 4) gathered = prefix[r][k+1];
      end
      for (int i = 0; i < 2 * PRODUCTS; i++) begin
        products = products + u_dut.u_energy.g_lane[r].u_lane.product_rows[i];
      end

      lane_ok = u_dut.u_energy.g_lane[r].u_lane.select_valid_q ==
          in_phase(since_q, 2, PER_RAIL + 1);
      lane_ok &= u_dut.u_energy.g_lane[r].u_lane.multiply_valid_q == in_phase(
          since_q, 3, PER_RAIL + 2
      );
      lane_ok &= u_dut.u_energy.g_lane[r].u_lane.compress_valid_q == in_phase(
          since_q, 4, PER_RAIL + 3
      );
      lane_ok &= u_dut.u_energy.g_lane[r].u_lane.add_valid_q == in_phase(since_q, 5, PER_RAIL + 4);

      if (in_phase(since_q, 2, PER_RAIL + 1)) begin
        lane_ok &= 32'(u_dut.u_energy.g_lane[r].u_lane.select_slot_q) == s - 2;
        lane_ok &= u_dut.u_energy.g_lane[r].u_lane.power_q == power[r*PER_RAIL+s-2];
      end
      if (in_phase(since_q, 3, PER_RAIL + 2)) begin
        lane_ok &= 32'(u_dut.u_energy.g_lane[r].u_lane.multiply_slot_q) == s - 3;
        lane_ok &= products == increment_q[r*PER_RAIL+s-3];
      end
      if (in_phase(since_q, 4, PER_RAIL + 3)) begin
        lane_ok &= 32'(u_dut.u_energy.g_lane[r].u_lane.compress_slot_q) == s - 4;
        lane_ok &= u_dut.u_energy.g_lane[r].u_lane.core_sum_q +
            u_dut.u_energy.g_lane[r].u_lane.core_carry_q ==
            given_q[r*PER_RAIL+s-4] + increment_q[r*PER_RAIL+s-4];
      end
      if (in_phase(since_q, 5, PER_RAIL + 4)) begin
        lane_ok &= 32'(u_dut.u_energy.g_lane[r].u_lane.add_slot_q) == s - 5;
        lane_ok &= u_dut.u_energy.g_lane[r].u_lane.done_energy ==
            given_q[r*PER_RAIL+s-5] + increment_q[r*PER_RAIL+s-5];
      end
      for (int k = 0; k < PER_RAIL; k++) begin
        if (s >= k + 6) begin
          lane_ok &= u_dut.u_energy.g_lane[r].next_q[k] ==
              given_q[r*PER_RAIL+k] + increment_q[r*PER_RAIL+k];
        end
      end

      // Running rail increment, then the rail's own add
      if (s >= 4) begin
        lane_ok &= u_dut.u_energy.g_lane[r].u_lane.rail_sum_q +
            u_dut.u_energy.g_lane[r].u_lane.rail_carry_q == gathered;
      end
      if (in_phase(since_q, COMMIT_DELAY - 1, COMMIT_DELAY)) begin
        lane_ok &= u_dut.u_energy.g_rail[r].sum_q + u_dut.u_energy.g_rail[r].carry_q ==
            u_dut.rail_energy[r] + rail_increment;
      end
      if (commit_due) begin
        lane_ok &= u_dut.u_energy.rail_next[r] == u_dut.rail_energy[r] + rail_increment;
      end
    end

    always_ff @(posedge clk) begin
      if (!first) begin
        l_lane : assert (lane_ok);
      end
    end
  end

  // Package trees and add
  logic package_ok;

  always_comb begin
    package_ok = 1'b1;
    if (in_phase(since_q, COMMIT_DELAY - 1, COMMIT_DELAY)) begin
      package_ok &= u_dut.u_energy.package_sum_q + u_dut.u_energy.package_carry_q ==
          u_dut.package_energy + total;
    end
    if (commit_due) package_ok &= u_dut.u_energy.package_next == u_dut.package_energy + total;
  end

  always_ff @(posedge clk) begin
    if (!first) begin
      l_run : assert (run_ok);
      l_package : assert (package_ok);
    end
  end

  // Sums of the design's own counters
  count_t [NUM_RAILS-1:0] core_sum;
  count_t rail_sum;

  always_comb begin
    rail_sum = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      core_sum[r] = '0;
      for (int c = r * PER_RAIL; c < (r + 1) * PER_RAIL; c++) begin
        core_sum[r] = core_sum[r] + u_dut.core_energy[c];
      end
      rail_sum = rail_sum + u_dut.rail_energy[r];
    end
  end

  // No energy count is ever lost
  logic cores_given;
  logic rails_summed;
  logic package_summed;
  logic copies_exact;

  always_comb begin
    cores_given  = 1'b1;
    copies_exact = u_dut.package_energy_snapshot == package_copy_q;
    for (int c = 0; c < NUM_CORES; c++) begin
      cores_given &= u_dut.core_energy[c] == given_q[c];
      copies_exact &= u_dut.core_energy_snapshot[c] == core_copy_q[c];
    end
    rails_summed = 1'b1;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rails_summed &= u_dut.rail_energy[r] == core_sum[r];
      copies_exact &= u_dut.rail_energy_snapshot[r] == rail_copy_q[r];
    end
    package_summed = u_dut.package_energy == rail_sum;
  end

  always_ff @(posedge clk) begin
    if (!first) begin
      l_cores_given : assert (cores_given);
      l_rails_summed : assert (rails_summed);
      l_package_summed : assert (package_summed);
      l_copies_exact : assert (copies_exact);
      l_commit_due : assert (u_dut.commit == commit_due);
    end
  end

endmodule
