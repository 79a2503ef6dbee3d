// Core frequency sums

module msk_est_fsum
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic window_close,
    input logic [NUM_CORES-1:0] powered,
    input logic [NUM_CORES-1:0] clocked,
    input level_t [NUM_CORES-1:0] level,
    input freq_t [NUM_LEVELS-1:0] level_freq,

    output freq_t [NUM_CORES-1:0] favg
);

  localparam int unsigned FSUM_W = FREQ_W + WINDOW_W;

  logic close_d1;
  freq_t [NUM_CORES-1:0] freq_q;
  logic [NUM_CORES-1:0][FSUM_W-1:0] fsum_acc;
  logic [NUM_CORES-1:0][FSUM_W-1:0] fsum_next;

  // Delay the window boundary with the data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_d1 <= 1'b0;
    end else begin
      close_d1 <= window_close;
    end
  end

  // Look up the frequency in force
  // The register starts from zero so that the first window after reset
  // counts only its own 256 cycles. A power-gated or clock-gated core runs
  // no clock and adds nothing.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n || !powered[c] || !clocked[c]) begin
        freq_q[c] <= '0;
      end else begin
        freq_q[c] <= level_freq[level[c]];
      end
    end
  end

  // Add this cycle's frequency
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fsum_next[c] = fsum_acc[c] + FSUM_W'(freq_q[c]);
    end
  end

  // Accumulate one cycle behind the window
  always_ff @(posedge clk) begin
    if (!rst_n || close_d1) begin
      fsum_acc <= '0;
    end else begin
      fsum_acc <= fsum_next;
    end
  end

  // Keep the window averages
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (close_d1) begin
        favg[c] <= fsum_next[c][FSUM_W-1-:FREQ_W];
      end
    end
  end

endmodule
