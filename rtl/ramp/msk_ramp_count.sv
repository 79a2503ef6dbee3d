// Bit count by carry-save tree

module msk_ramp_count #(
    parameter int unsigned NUM_BITS = 24,
    parameter int unsigned WIDTH = $clog2(NUM_BITS + 1)
) (
    input logic [NUM_BITS-1:0] bits,
    output logic [WIDTH-1:0] count
);

  logic [NUM_BITS-1:0][WIDTH-1:0] rows;
  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;

  for (genvar index = 0; index < NUM_BITS; index++) begin : g_bit
    assign rows[index] = WIDTH'(bits[index]);
  end

  msk_csa_tree #(
      .ROWS (NUM_BITS),
      .WIDTH(WIDTH)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

  // Add the last two rows
  assign count = sum + carry;

endmodule
