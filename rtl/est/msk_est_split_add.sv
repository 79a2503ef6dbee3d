// Carry-select adder

module msk_est_split_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] left,
    input  logic [WIDTH-1:0] right,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low;
  logic [HIGH_W-1:0] high_no_carry;
  logic [HIGH_W-1:0] high_carry;

  // Add the halves side by side
  assign low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
  assign high_no_carry = left[WIDTH-1:LOW_W] + right[WIDTH-1:LOW_W];
  assign high_carry = left[WIDTH-1:LOW_W] + right[WIDTH-1:LOW_W] + HIGH_W'(1);

  // Pick the upper half by the lower carry
  assign sum = {low[LOW_W] ? high_carry : high_no_carry, low[LOW_W-1:0]};

endmodule
