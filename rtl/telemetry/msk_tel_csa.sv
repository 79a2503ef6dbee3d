// Carry-save tree

module msk_tel_csa #(
    parameter int unsigned ROWS  = 4,
    parameter int unsigned WIDTH = 80
) (
    input logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // Rows left after a number of full-adder levels
  function automatic int unsigned remaining(int unsigned levels);
    int unsigned count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned depth();
    int unsigned levels = 0;
    while (remaining(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = depth();

  // Each level turns three rows into a sum row and a carry row one bit up,
  // dropping the carry out of the top bit (sums are modulo 2^WIDTH)
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = remaining(level);

    logic [COUNT-1:0][WIDTH-1:0] level_rows;

    if (level == 0) begin : g_input
      assign level_rows = rows;
    end else begin : g_reduce
      localparam int unsigned ABOVE = remaining(level - 1);
      localparam int unsigned TRIPLES = ABOVE / 3;

      for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_triple
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-2:0] majority;

        assign a = g_level[level-1].level_rows[3*triple];
        assign b = g_level[level-1].level_rows[3*triple+1];
        assign c = g_level[level-1].level_rows[3*triple+2];
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign level_rows[2*triple] = a ^ b ^ c;
        assign level_rows[2*triple+1] = {majority, 1'b0};
      end

      for (genvar row = 3 * TRIPLES; row < ABOVE; row++) begin : g_pass
        assign level_rows[row-TRIPLES] = g_level[level-1].level_rows[row];
      end
    end
  end

  assign sum   = g_level[LEVELS].level_rows[0];
  assign carry = g_level[LEVELS].level_rows[1];

endmodule
