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
  localparam int unsigned UPPER_W = MAG_HI + RECIP_W + 1;
  localparam int unsigned LOWER_W = MAG_LO + RECIP_W + 1;

  localparam int unsigned CARRY_W = LOWER_W - MAG_LO;

  // Join the halves in two segments side by side and pick the upper one by
  // the lower carry, because the synthesized adders ripple and a ripple over
  // all bits misses the cycle at the slow corner
  function automatic logic [FULL_W-1:0] join_halves(logic [UPPER_W-1:0] high,
                                                    logic [LOWER_W-1:0] low);
    logic [CARRY_W:0] middle;
    logic [UPPER_W-CARRY_W-1:0] top;
    middle = {1'b0, high[CARRY_W-1:0]} + {1'b0, low[LOWER_W-1:MAG_LO]};
    top = middle[CARRY_W] ? high[UPPER_W-1:CARRY_W] + 1'b1 : high[UPPER_W-1:CARRY_W];
    return FULL_W'({top, middle[CARRY_W-1:0], low[MAG_LO-1:0]});
  endfunction

  logic [NUM_RAILS-1:0] negative[4];
  logic [MAG_W-1:0] magnitude[NUM_RAILS];
  recip_t recip_copy[NUM_RAILS];
  logic [MAG_HI+REC_HI-1:0] part_hh[NUM_RAILS];
  logic [MAG_HI+REC_LO-1:0] part_hl[NUM_RAILS];
  logic [MAG_LO+REC_HI-1:0] part_lh[NUM_RAILS];
  logic [MAG_LO+REC_LO-1:0] part_ll[NUM_RAILS];
  logic [UPPER_W-1:0] upper[NUM_RAILS];
  logic [LOWER_W-1:0] lower[NUM_RAILS];
  logic [RAIL_CURRENT_W-1:0] amps[NUM_RAILS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic recip_t recip = recip_copy[r];
      automatic logic [FULL_W-1:0] full;
      negative[0][r] <= rail_delta[r][RAIL_SUM_W];
      magnitude[r] <= rail_delta[r][RAIL_SUM_W] ? MAG_W'(-rail_delta[r]) : MAG_W'(rail_delta[r]);

      // Copy the reciprocal beside its products, because the bank's register
      // drives every consumer. The bank holds it from one commit to the next.
      recip_copy[r] <= rail_recip[r];

      negative[1][r] <= negative[0][r];
      part_hh[r] <= magnitude[r][MAG_W-1:MAG_LO] * recip[RECIP_W-1:REC_LO];
      part_hl[r] <= magnitude[r][MAG_W-1:MAG_LO] * recip[REC_LO-1:0];
      part_lh[r] <= magnitude[r][MAG_LO-1:0] * recip[RECIP_W-1:REC_LO];
      part_ll[r] <= magnitude[r][MAG_LO-1:0] * recip[REC_LO-1:0];

      // Add the products of each magnitude half
      negative[2][r] <= negative[1][r];
      upper[r] <= (UPPER_W'(part_hh[r]) << REC_LO) + UPPER_W'(part_hl[r]);
      lower[r] <= (LOWER_W'(part_lh[r]) << REC_LO) + LOWER_W'(part_ll[r]);

      negative[3][r] <= negative[2][r];
      full = join_halves(upper[r], lower[r]) >> RECIP_FRAC;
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
          rail_pred_delta[r] <= negative[3][r] ? -$signed({1'b0, amps[r]}) :
              $signed({1'b0, amps[r]});
        end
      end
    end
  end

endmodule
