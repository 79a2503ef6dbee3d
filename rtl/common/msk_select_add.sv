// Carry-select adder

module msk_select_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEGMENTS = 2
) (
    input logic [WIDTH-1:0] left,
    input logic [WIDTH-1:0] right,
    input logic carry_in,
    output logic [WIDTH-1:0] sum,
    output logic carry_out
);

  localparam int unsigned SEGMENT_W = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  logic [SEGMENTS:0] carry;

  assign carry[0] = carry_in;

  // Add every segment for both carries side by side, because the synthesized
  // adders ripple, and pick each upper segment by the carry below it
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT_W;
    localparam int unsigned HIGH = (LOW + SEGMENT_W < WIDTH) ? LOW + SEGMENT_W : WIDTH;
    localparam int unsigned SIZE = HIGH - LOW;

    if (segment == 0) begin : g_first
      logic [SIZE:0] plain;

      assign plain = {1'b0, left[HIGH-1:LOW]} + {1'b0, right[HIGH-1:LOW]} + (SIZE + 1)'(carry_in);
      assign sum[HIGH-1:LOW] = plain[SIZE-1:0];
      assign carry[segment+1] = plain[SIZE];
    end else begin : g_upper
      logic [SIZE:0] plain;
      logic [SIZE:0] raised;

      assign plain = {1'b0, left[HIGH-1:LOW]} + {1'b0, right[HIGH-1:LOW]};
      assign raised = {1'b0, left[HIGH-1:LOW]} + {1'b0, right[HIGH-1:LOW]} + (SIZE + 1)'(1);
      assign sum[HIGH-1:LOW] = carry[segment] ? raised[SIZE-1:0] : plain[SIZE-1:0];
      assign carry[segment+1] = carry[segment] ? raised[SIZE] : plain[SIZE];
    end
  end

  assign carry_out = carry[SEGMENTS];

endmodule
