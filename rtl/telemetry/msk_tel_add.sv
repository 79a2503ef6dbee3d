// Carry-select adder

module msk_tel_add #(
    parameter int unsigned WIDTH = 40,
    parameter int unsigned SEGMENT_W = 16
) (
    input logic [WIDTH-1:0] left,
    input logic [WIDTH-1:0] right,
    input logic carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;

  // Ripple segments of 16 bits and pick each upper one by the carry below,
  // because the synthesized adders ripple and a longer ripple misses the
  // cycle at the slow corner. The carry out of the top is dropped.
  logic [SEGMENTS-1:0] carry;

  assign carry[0] = carry_in;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT_W;
    localparam int unsigned SIZE = (WIDTH - LOW < SEGMENT_W) ? WIDTH - LOW : SEGMENT_W;

    if (segment == SEGMENTS - 1) begin : g_top
      logic [SIZE-1:0] without_carry;
      logic [SIZE-1:0] with_carry;

      assign without_carry = left[LOW+:SIZE] + right[LOW+:SIZE];
      assign with_carry = left[LOW+:SIZE] + right[LOW+:SIZE] + SIZE'(1);
      assign sum[LOW+:SIZE] = carry[segment] ? with_carry : without_carry;
    end else begin : g_inner
      logic [SIZE:0] without_carry;
      logic [SIZE:0] with_carry;

      assign without_carry = {1'b0, left[LOW+:SIZE]} + {1'b0, right[LOW+:SIZE]};
      assign with_carry = {1'b0, left[LOW+:SIZE]} + {1'b0, right[LOW+:SIZE]} + (SIZE + 1)'(1);
      assign {carry[segment+1], sum[LOW+:SIZE]} = carry[segment] ? with_carry : without_carry;
    end
  end

endmodule
