// Segment adder for both carries in

module msk_tel_add #(
    parameter int unsigned WIDTH = 20,
    parameter int unsigned SUM_W = WIDTH + 1
) (
    input  logic [WIDTH-1:0] left,
    input  logic [WIDTH-1:0] right,
    output logic [SUM_W-1:0] plain,
    output logic [SUM_W-1:0] raised
);

  // Add with a carry in of 0, and of 1
  assign plain  = SUM_W'(left) + SUM_W'(right);
  assign raised = SUM_W'(left) + SUM_W'(right) + SUM_W'(1);

endmodule
