// Activity window and snapshot

module msk_est_window
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 64,
    parameter int unsigned NUM_EVENTS = 16
) (
    input logic clk,
    input logic rst_n,

    input act_t [NUM_CORES-1:0][NUM_EVENTS-1:0] activity,
    input logic [NUM_CORES-1:0] powered,
    input temp_t [NUM_CORES-1:0] temp,
    input level_t [NUM_CORES-1:0] level,

    output logic window_close,
    output count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_snap,
    output logic [NUM_CORES-1:0][POWERED_W-1:0] powered_snap,
    output temp_t [NUM_CORES-1:0] temp_snap,
    output level_t [NUM_CORES-1:0] level_snap
);

  localparam logic [WINDOW_W-1:0] LAST_BUT_ONE = WINDOW_W'(WINDOW_CYCLES - 2);

  logic [WINDOW_W-1:0] window_count;
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_acc;
  count_t [NUM_CORES-1:0][NUM_EVENTS-1:0] count_next;
  logic [NUM_CORES-1:0][POWERED_W-1:0] powered_acc;
  logic [NUM_CORES-1:0][POWERED_W-1:0] powered_next;

  // Count cycles of the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= '0;
      window_close <= 1'b0;
    end else begin
      window_count <= window_count + WINDOW_W'(1);
      window_close <= window_count == LAST_BUT_ONE;
    end
  end

  // Add this cycle's samples
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        count_next[c][e] = count_acc[c][e] + COUNT_W'(activity[c][e]);
      end
      powered_next[c] = powered_acc[c] + POWERED_W'(powered[c]);
    end
  end

  // Restart after the closing cycle
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n || window_close) begin
        count_acc[c]   <= '0;
        powered_acc[c] <= '0;
      end else begin
        count_acc[c]   <= count_next[c];
        powered_acc[c] <= powered_next[c];
      end
    end
  end

  // Take the snapshot on the closing edge
  always_ff @(posedge clk) begin
    if (window_close) begin
      count_snap   <= count_next;
      powered_snap <= powered_next;
      temp_snap    <= temp;
      level_snap   <= level;
    end
  end

endmodule
