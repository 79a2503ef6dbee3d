// Energy counters of cores, rails and package

module msk_tel_energy
  import msk_pkg::*;
#(
    parameter  int unsigned NUM_CORES   = 64,
    parameter  int unsigned NUM_RAILS   = 8,
    parameter  int unsigned SCALE_WIDTH = TEL_SCALE_W,
    parameter  int unsigned INT_W       = ENERGY_W,
    localparam int unsigned COUNTER_W   = INT_W + ENERGY_FRAC_W
) (
    input logic clk,
    input logic rst_n,
    input logic window_done,
    input power_t [NUM_CORES-1:0] power,
    input logic [SCALE_WIDTH-1:0] scale,
    input logic snapshot,

    // Live counters, integer and fraction
    output logic commit,
    output logic [NUM_CORES-1:0][COUNTER_W-1:0] core_energy,
    output logic [NUM_RAILS-1:0][COUNTER_W-1:0] rail_energy,
    output logic [COUNTER_W-1:0] package_energy,

    // Snapshot, integer part
    output logic [NUM_CORES-1:0][INT_W-1:0] core_snapshot,
    output logic [NUM_RAILS-1:0][INT_W-1:0] rail_snapshot,
    output logic [INT_W-1:0] package_snapshot
);

  localparam int unsigned PER_RAIL = NUM_CORES / NUM_RAILS;
  localparam int unsigned SLOT_W = $clog2(PER_RAIL);

  // Phases of a window, counted from the cycle after window_done
  localparam int unsigned FEED_LAST = PER_RAIL;
  localparam int unsigned RAIL_COMPRESS = PER_RAIL + 3;
  localparam int unsigned RAIL_ADD = RAIL_COMPRESS + 1;
  localparam int unsigned COMMIT = RAIL_COMPRESS + 2;
  localparam int unsigned PHASE_W = $clog2(COMMIT + 1);

  logic [PHASE_W-1:0] phase_q;
  logic [SCALE_WIDTH-1:0] scale_q;
  logic feed;
  logic [SLOT_W-1:0] feed_slot;

  // Run the lanes once per window with the scale in force at window_done.
  // A window_done during a run would mix two banks, so it is not taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      scale_q <= '0;
    end else if (phase_q == '0) begin
      if (window_done) begin
        phase_q <= PHASE_W'(1);
        scale_q <= scale;
      end
    end else begin
      phase_q <= (phase_q == PHASE_W'(COMMIT)) ? '0 : phase_q + PHASE_W'(1);
    end
  end

  assign feed = (phase_q != '0) && (phase_q <= PHASE_W'(FEED_LAST));
  assign feed_slot = SLOT_W'(phase_q - PHASE_W'(1));
  assign commit = phase_q == PHASE_W'(COMMIT);

  // One lane per rail, each taking its cores in turn
  logic [NUM_CORES-1:0][COUNTER_W-1:0] core_next;
  logic [NUM_RAILS-1:0][COUNTER_W-1:0] increment_sum;
  logic [NUM_RAILS-1:0][COUNTER_W-1:0] increment_carry;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_lane
    logic done;
    logic [SLOT_W-1:0] done_slot;
    logic [COUNTER_W-1:0] done_energy;

    msk_tel_lane #(
        .PER_RAIL(PER_RAIL),
        .SCALE_WIDTH(SCALE_WIDTH),
        .COUNTER_W(COUNTER_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .feed(feed),
        .feed_slot(feed_slot),
        .power(power[r*PER_RAIL+:PER_RAIL]),
        .scale(scale_q),
        .energy(core_energy[r*PER_RAIL+:PER_RAIL]),
        .done(done),
        .done_slot(done_slot),
        .done_energy(done_energy),
        .increment_sum(increment_sum[r]),
        .increment_carry(increment_carry[r])
    );

    // Hold each core's new count until the commit
    logic [PER_RAIL-1:0][COUNTER_W-1:0] next_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_q <= '0;
      end else if (done) begin
        next_q[done_slot] <= done_energy;
      end
    end

    assign core_next[r*PER_RAIL+:PER_RAIL] = next_q;
  end

  // Add each rail's increment to its counter
  logic rail_compress;
  logic rail_add;
  logic [NUM_RAILS-1:0][COUNTER_W-1:0] rail_next;

  assign rail_compress = phase_q == PHASE_W'(RAIL_COMPRESS);
  assign rail_add = phase_q == PHASE_W'(RAIL_ADD);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic [COUNTER_W-1:0] sum;
    logic [COUNTER_W-1:0] carry;
    logic [COUNTER_W-1:0] sum_q;
    logic [COUNTER_W-1:0] carry_q;

    msk_csa_tree #(
        .ROWS (3),
        .WIDTH(COUNTER_W)
    ) u_csa (
        .rows ({rail_energy[r], increment_sum[r], increment_carry[r]}),
        .sum  (sum),
        .carry(carry)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sum_q   <= '0;
        carry_q <= '0;
      end else if (rail_compress) begin
        sum_q   <= sum;
        carry_q <= carry;
      end
    end

    msk_tel_split_add #(
        .WIDTH(COUNTER_W)
    ) u_add (
        .clk(clk),
        .rst_n(rst_n),
        .enable(rail_add),
        .sum_row(sum_q),
        .carry_row(carry_q),
        .result(rail_next[r])
    );
  end

  // Add every rail increment to the package counter
  logic [COUNTER_W-1:0] package_sum;
  logic [COUNTER_W-1:0] package_carry;
  logic [COUNTER_W-1:0] package_sum_q;
  logic [COUNTER_W-1:0] package_carry_q;
  logic [COUNTER_W-1:0] package_next;

  msk_csa_tree #(
      .ROWS (2 * NUM_RAILS + 1),
      .WIDTH(COUNTER_W)
  ) u_package_csa (
      .rows ({package_energy, increment_sum, increment_carry}),
      .sum  (package_sum),
      .carry(package_carry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      package_sum_q   <= '0;
      package_carry_q <= '0;
    end else if (rail_compress) begin
      package_sum_q   <= package_sum;
      package_carry_q <= package_carry;
    end
  end

  msk_tel_split_add #(
      .WIDTH(COUNTER_W)
  ) u_package_add (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rail_add),
      .sum_row(package_sum_q),
      .carry_row(package_carry_q),
      .result(package_next)
  );

  // Commit every counter on one edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_energy <= '0;
      rail_energy <= '0;
      package_energy <= '0;
    end else if (commit) begin
      core_energy <= core_next;
      rail_energy <= rail_next;
      package_energy <= package_next;
    end
  end

  // Copy the counters as they stand after this edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_snapshot <= '0;
      rail_snapshot <= '0;
      package_snapshot <= '0;
    end else if (snapshot) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        core_snapshot[c] <= commit ? core_next[c][COUNTER_W-1:ENERGY_FRAC_W] :
            core_energy[c][COUNTER_W-1:ENERGY_FRAC_W];
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_snapshot[r] <= commit ? rail_next[r][COUNTER_W-1:ENERGY_FRAC_W] :
            rail_energy[r][COUNTER_W-1:ENERGY_FRAC_W];
      end
      package_snapshot <= commit ? package_next[COUNTER_W-1:ENERGY_FRAC_W] :
          package_energy[COUNTER_W-1:ENERGY_FRAC_W];
    end
  end

endmodule
