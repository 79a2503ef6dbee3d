// Bit count by carry-save tree

module msk_ramp_count #(
    parameter int unsigned NUM_BITS = 24,
    parameter int unsigned WIDTH = $clog2(NUM_BITS + 1)
) (
    input logic [NUM_BITS-1:0] bits,
    output logic [WIDTH-1:0] count
);

  // Rows left after some levels of full adders
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows;
    rows = NUM_BITS;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned rows;
    int unsigned levels;
    rows   = NUM_BITS;
    levels = 0;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned ROWS = rows_after(level);

    logic [ROWS-1:0][WIDTH-1:0] rows;

    if (level == 0) begin : g_input
      for (genvar index = 0; index < NUM_BITS; index++) begin : g_bit
        assign rows[index] = WIDTH'(bits[index]);
      end
    end else begin : g_reduce
      localparam int unsigned GROUPS = rows_after(level - 1) / 3;

      // Reduce each group of three rows to a sum and a carry row
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] first;
        logic [WIDTH-1:0] second;
        logic [WIDTH-1:0] third;

        assign first = g_level[level-1].rows[3*group];
        assign second = g_level[level-1].rows[3*group+1];
        assign third = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = first ^ second ^ third;
        assign rows[2*group+1] = {
          (first[WIDTH-2:0] & second[WIDTH-2:0]) | (first[WIDTH-2:0] & third[WIDTH-2:0]) |
              (second[WIDTH-2:0] & third[WIDTH-2:0]),
          1'b0
        };
      end

      for (genvar row = 2 * GROUPS; row < ROWS; row++) begin : g_pass
        assign rows[row] = g_level[level-1].rows[row+GROUPS];
      end
    end
  end

  // Add the last two rows
  if (rows_after(LEVELS) == 1) begin : g_single
    assign count = g_level[LEVELS].rows[0];
  end else begin : g_final
    assign count = g_level[LEVELS].rows[0] + g_level[LEVELS].rows[1];
  end

endmodule
