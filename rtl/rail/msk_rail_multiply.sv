// Signed multiplier with a carry-save result

module msk_rail_multiply #(
    parameter int unsigned WIDTH = 18
) (
    input logic signed [WIDTH-1:0] left,
    input logic signed [WIDTH-1:0] right,
    output logic [2*WIDTH-1:0] sum,
    output logic [2*WIDTH-1:0] carry
);

  localparam int unsigned PRODUCT_W = 2 * WIDTH;

  // The rows follow Baugh and Wooley, so every row is non-negative and the
  // product is sum + carry + 2^WIDTH - 2^(2*WIDTH-1). The caller adds that
  // constant once for all its products, so no adder is needed here.
  logic [WIDTH-1:0][PRODUCT_W-1:0] rows;

  for (genvar row = 0; row < WIDTH; row++) begin : g_row
    if (row == WIDTH - 1) begin : g_sign
      assign rows[row] = PRODUCT_W'({
        left[WIDTH-1] & right[row], ~(left[WIDTH-2:0] & {(WIDTH - 1) {right[row]}})
      }) << row;
    end else begin : g_plain
      assign rows[row] = PRODUCT_W'({
        ~(left[WIDTH-1] & right[row]), left[WIDTH-2:0] & {(WIDTH - 1) {right[row]}}
      }) << row;
    end
  end

  msk_csa_tree #(
      .ROWS (WIDTH),
      .WIDTH(PRODUCT_W)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
