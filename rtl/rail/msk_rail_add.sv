// Carry-select adder

module msk_rail_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEGMENT_W = 16
) (
    input logic [WIDTH-1:0] left,
    input logic [WIDTH-1:0] right,
    input logic carry_in,
    output logic [WIDTH-1:0] sum,
    output logic carry_out
);

  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;

  // The synthesized adders ripple, and a ripple longer than about 16 bits
  // misses the cycle at the slow corner. Each segment adds both ways and the
  // carry out of the segment below picks the result.
  logic carry[SEGMENTS+1];

  assign carry[0] = carry_in;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT_W;
    localparam int unsigned SIZE = (WIDTH - LOW < SEGMENT_W) ? WIDTH - LOW : SEGMENT_W;

    logic [SIZE:0] sum_zero;
    logic [SIZE:0] sum_one;

    assign sum_zero = {1'b0, left[LOW+:SIZE]} + {1'b0, right[LOW+:SIZE]};
    assign sum_one = {1'b0, left[LOW+:SIZE]} + {1'b0, right[LOW+:SIZE]} + (SIZE + 1)'(1);
    assign sum[LOW+:SIZE] = carry[segment] ? sum_one[SIZE-1:0] : sum_zero[SIZE-1:0];
    assign carry[segment+1] = carry[segment] ? sum_one[SIZE] : sum_zero[SIZE];
  end

  assign carry_out = carry[SEGMENTS];

endmodule
