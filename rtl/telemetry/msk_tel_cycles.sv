// Cycle counter with snapshot

module msk_tel_cycles #(
    parameter int unsigned WIDTH = 48
) (
    input logic clk,
    input logic rst_n,
    input logic count,
    input logic snapshot,
    output logic [WIDTH-1:0] value,
    output logic [WIDTH-1:0] snapshot_value
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam logic [LOW_W-1:0] LOW_FULL = '1;
  localparam logic [LOW_W-1:0] LOW_ALMOST_FULL = LOW_FULL - LOW_W'(1);

  logic [LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic low_full_q;
  logic [LOW_W-1:0] low_next;
  logic [HIGH_W-1:0] high_next;

  // The high half steps in the cycle the low half wraps. The wrap is known a
  // cycle ahead from low_full_q, so no carry is ever pending and every edge
  // leaves the exact count. Both halves are stepped ahead of count and picked
  // by it, because count arrives late from the ramp grants.
  logic [LOW_W-1:0] low_step;
  logic [HIGH_W-1:0] high_step;

  assign low_step  = low_q + LOW_W'(1);
  assign high_step = high_q + HIGH_W'(1);
  assign low_next  = count ? low_step : low_q;
  assign high_next = (count && low_full_q) ? high_step : high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q <= '0;
      high_q <= '0;
      low_full_q <= 1'b0;
    end else begin
      low_q <= low_next;
      high_q <= high_next;
      low_full_q <= count ? (low_q == LOW_ALMOST_FULL) : low_full_q;
    end
  end

  assign value = {high_q, low_q};

  // Take the value after this edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_value <= '0;
    end else if (snapshot) begin
      snapshot_value <= {high_next, low_next};
    end
  end

endmodule
