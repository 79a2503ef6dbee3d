// Allocator carry-save reduction

module msk_alloc_share_csa #(
    parameter int unsigned COUNT = 64,
    parameter int unsigned WIDTH = 30
) (
    input  logic [WIDTH-1:0] operand[COUNT],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // Rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows = COUNT;
    for (int unsigned i = 0; i < levels; i++) rows = (rows / 3) * 2 + rows % 3;
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // Compress three rows into two per group, and pass the rest down
  for (genvar lv = 0; lv <= LEVELS; lv++) begin : g_level
    localparam int unsigned ROWS = rows_after(lv);

    logic [WIDTH-1:0] row[ROWS];

    if (lv == 0) begin : g_load
      assign row = operand;
    end else begin : g_compress
      localparam int unsigned GROUPS = rows_after(lv - 1) / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-2:0] majority;

        assign a = g_level[lv-1].row[3*g];
        assign b = g_level[lv-1].row[3*g+1];
        assign c = g_level[lv-1].row[3*g+2];
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign row[2*g] = a ^ b ^ c;
        assign row[2*g+1] = {majority, 1'b0};
      end

      for (genvar i = 2 * GROUPS; i < ROWS; i++) begin : g_pass
        assign row[i] = g_level[lv-1].row[i+GROUPS];
      end
    end
  end

  assign sum   = g_level[LEVELS].row[0];
  assign carry = g_level[LEVELS].row[1];

endmodule
