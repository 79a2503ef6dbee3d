// Allocator predictor deltas

module msk_alloc_predictor
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    localparam int unsigned LOCAL_W = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned CORE_W = $clog2(NUM_CORES),
    localparam int unsigned RAIL_SUM_W = POWER_W + LOCAL_W,
    localparam int unsigned PKG_SUM_W = POWER_W + CORE_W
) (
    input logic clk,
    input logic rst_n,
    input logic capture,
    input logic publish,
    input logic [PKG_SUM_W-1:0] window_total,
    input logic [RAIL_SUM_W-1:0] window_rail[NUM_RAILS],
    input logic [PKG_SUM_W-1:0] commit_total,
    input logic [RAIL_SUM_W-1:0] commit_rail[NUM_RAILS],
    input recip_t [NUM_RAILS-1:0] rail_recip,
    output logic pred_valid,
    output logic signed [PKG_POWER_W:0] pkg_pred_delta,
    output logic signed [RAIL_CURRENT_W:0] rail_pred_delta[NUM_RAILS]
);

  localparam int unsigned MAG_W = RAIL_SUM_W;
  localparam int unsigned MAG_HI = MAG_W - MAG_W / 2;
  localparam int unsigned MAG_LO = MAG_W / 2;
  localparam int unsigned REC_HI = RECIP_W - RECIP_W / 2;
  localparam int unsigned REC_LO = RECIP_W / 2;
  localparam int unsigned FULL_W = MAG_W + RECIP_W;

  // Take the differences of the two sums
  logic signed [PKG_POWER_W:0] commit_power;
  logic signed [PKG_POWER_W:0] window_power;
  logic signed [PKG_POWER_W:0] pkg_delta;
  logic signed [RAIL_SUM_W:0] rail_delta[NUM_RAILS];
  assign commit_power = {1'b0, PKG_POWER_W'(commit_total)};
  assign window_power = {1'b0, PKG_POWER_W'(window_total)};

  always_ff @(posedge clk) begin
    if (capture) begin
      pkg_delta <= commit_power - window_power;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_delta[r] <= $signed({1'b0, commit_rail[r]}) - $signed({1'b0, window_rail[r]});
      end
    end
  end

  // Convert each rail's power to current in partial products
  logic [NUM_RAILS-1:0] negative[3];
  logic [MAG_W-1:0] magnitude[NUM_RAILS];
  logic [MAG_HI+REC_HI-1:0] part_hh[NUM_RAILS];
  logic [MAG_HI+REC_LO-1:0] part_hl[NUM_RAILS];
  logic [MAG_LO+REC_HI-1:0] part_lh[NUM_RAILS];
  logic [MAG_LO+REC_LO-1:0] part_ll[NUM_RAILS];
  logic [RAIL_CURRENT_W-1:0] amps[NUM_RAILS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic recip_t recip = rail_recip[r];
      automatic logic [FULL_W-1:0] full;
      negative[0][r] <= rail_delta[r][RAIL_SUM_W];
      magnitude[r] <= rail_delta[r][RAIL_SUM_W] ? MAG_W'(-rail_delta[r]) : MAG_W'(rail_delta[r]);

      negative[1][r] <= negative[0][r];
      part_hh[r] <= magnitude[r][MAG_W-1:MAG_LO] * recip[RECIP_W-1:REC_LO];
      part_hl[r] <= magnitude[r][MAG_W-1:MAG_LO] * recip[REC_LO-1:0];
      part_lh[r] <= magnitude[r][MAG_LO-1:0] * recip[RECIP_W-1:REC_LO];
      part_ll[r] <= magnitude[r][MAG_LO-1:0] * recip[REC_LO-1:0];

      negative[2][r] <= negative[1][r];
      full = (FULL_W'(part_hh[r]) << (MAG_LO + REC_LO)) + (FULL_W'(part_hl[r]) << MAG_LO) +
          (FULL_W'(part_lh[r]) << REC_LO) + FULL_W'(part_ll[r]);
      full = full >> RECIP_FRAC;
      amps[r] <= (full > FULL_W'({RAIL_CURRENT_W{1'b1}})) ? {RAIL_CURRENT_W{1'b1}} :
          full[RAIL_CURRENT_W-1:0];
    end
  end

  // Publish the deltas
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_valid <= 1'b0;
      pkg_pred_delta <= '0;
      for (int r = 0; r < NUM_RAILS; r++) rail_pred_delta[r] <= '0;
    end else begin
      pred_valid <= publish;
      if (publish) begin
        pkg_pred_delta <= pkg_delta;
        for (int r = 0; r < NUM_RAILS; r++) begin
          rail_pred_delta[r] <= negative[2][r] ? -$signed({1'b0, amps[r]}) :
              $signed({1'b0, amps[r]});
        end
      end
    end
  end

endmodule
