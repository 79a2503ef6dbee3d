// Carry-save tree

module msk_csa_tree #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 32
) (
    input logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // Rows left after some levels of full adders
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned count;
    int unsigned levels;
    count  = ROWS;
    levels = 0;
    while (count > 2) begin
      count -= count / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // Each level turns three rows into a sum row and a carry row one bit up,
  // dropping the carry out of the top bit (sums are modulo 2^WIDTH), and
  // passes the rest down
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(level);

    logic [COUNT-1:0][WIDTH-1:0] level_rows;

    if (level == 0) begin : g_input
      assign level_rows = rows;
    end else begin : g_reduce
      localparam int unsigned GROUPS = rows_after(level - 1) / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] first;
        logic [WIDTH-1:0] second;
        logic [WIDTH-1:0] third;
        logic [WIDTH-2:0] majority;

        assign first = g_level[level-1].level_rows[3*group];
        assign second = g_level[level-1].level_rows[3*group+1];
        assign third = g_level[level-1].level_rows[3*group+2];
        assign majority = (first[WIDTH-2:0] & second[WIDTH-2:0]) |
            (first[WIDTH-2:0] & third[WIDTH-2:0]) | (second[WIDTH-2:0] & third[WIDTH-2:0]);
        assign level_rows[2*group] = first ^ second ^ third;
        assign level_rows[2*group+1] = {majority, 1'b0};
      end

      for (genvar row = 2 * GROUPS; row < COUNT; row++) begin : g_pass
        assign level_rows[row] = g_level[level-1].level_rows[row+GROUPS];
      end
    end
  end

  assign sum = g_level[LEVELS].level_rows[0];

  // A single row has no carry
  if (rows_after(LEVELS) == 1) begin : g_single
    assign carry = '0;
  end else begin : g_pair
    assign carry = g_level[LEVELS].level_rows[1];
  end

endmodule
