// Unsigned multiplier with a carry-save result

module msk_csa_multiply #(
    parameter int unsigned LEFT_W = 16,
    parameter int unsigned RIGHT_W = 16,
    parameter int unsigned PRODUCT_W = LEFT_W + RIGHT_W
) (
    input logic [LEFT_W-1:0] left,
    input logic [RIGHT_W-1:0] right,
    output logic [PRODUCT_W-1:0] sum,
    output logic [PRODUCT_W-1:0] carry
);

  // One row for each bit of the right operand, so that no adder is needed
  // here. The product is sum + carry, modulo 2^PRODUCT_W.
  logic [RIGHT_W-1:0][PRODUCT_W-1:0] rows;

  for (genvar row = 0; row < RIGHT_W; row++) begin : g_row
    assign rows[row] = PRODUCT_W'(left & {LEFT_W{right[row]}}) << row;
  end

  msk_csa_tree #(
      .ROWS (RIGHT_W),
      .WIDTH(PRODUCT_W)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
