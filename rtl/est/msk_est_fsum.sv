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

    output freq_t [NUM_CORES-1:0] favg_run,
    output freq_t [NUM_CORES-1:0] favg_window
);

  localparam int unsigned FSUM_W = FREQ_W + WINDOW_W;

  logic close_d1;
  freq_t [NUM_CORES-1:0] freq_q;
  freq_t [NUM_CORES-1:0] wfreq_q;
  logic [NUM_CORES-1:0][FSUM_W-1:0] fsum_acc;
  logic [NUM_CORES-1:0][FSUM_W-1:0] fsum_next;
  logic [NUM_CORES-1:0][FSUM_W-1:0] wsum_acc;
  logic [NUM_CORES-1:0][FSUM_W-1:0] wsum_next;

  // Delay the window boundary with the data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_d1 <= 1'b0;
    end else begin
      close_d1 <= window_close;
    end
  end

  // Look up the frequency in force
  // The registers start from zero so that the first window after reset
  // counts only its own 256 cycles. The running sum drops clock-gated
  // cycles, the window sum keeps them, so that the predictor prices a core
  // that gates its clock for part of every window at its held level.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n || !powered[c]) begin
        freq_q[c]  <= '0;
        wfreq_q[c] <= '0;
      end else begin
        freq_q[c]  <= clocked[c] ? level_freq[level[c]] : '0;
        wfreq_q[c] <= level_freq[level[c]];
      end
    end
  end

  // Add this cycle's frequencies
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fsum_next[c] = fsum_acc[c] + FSUM_W'(freq_q[c]);
      wsum_next[c] = wsum_acc[c] + FSUM_W'(wfreq_q[c]);
    end
  end

  // Accumulate one cycle behind the window
  always_ff @(posedge clk) begin
    if (!rst_n || close_d1) begin
      fsum_acc <= '0;
      wsum_acc <= '0;
    end else begin
      fsum_acc <= fsum_next;
      wsum_acc <= wsum_next;
    end
  end

  // Keep the window averages
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (close_d1) begin
        favg_run[c]    <= fsum_next[c][FSUM_W-1-:FREQ_W];
        favg_window[c] <= wsum_next[c][FSUM_W-1-:FREQ_W];
      end
    end
  end

endmodule
