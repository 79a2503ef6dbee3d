// Allocator water level

module msk_alloc_water #(
    parameter int unsigned MAX_COUNT = 64,
    parameter int unsigned VALUE_W = 30,
    parameter int unsigned SERVED_W = 30,
    localparam int unsigned COUNT_W = $clog2(MAX_COUNT + 1),
    localparam int unsigned REM_W = VALUE_W + 1
) (
    input logic clk,
    input logic signed [REM_W-1:0] remainder,
    input logic [SERVED_W-1:0] served,
    input logic [COUNT_W-1:0] count,
    output logic [VALUE_W-1:0] level
);

  localparam int unsigned RECIP_SHIFT = 17;
  localparam int unsigned RECIP_W = RECIP_SHIFT + 1;
  localparam int unsigned ENTRIES = 1 << COUNT_W;
  localparam int unsigned PARTS = 3;
  localparam int unsigned SLICE_W = (VALUE_W + PARTS - 1) / PARTS;
  localparam int unsigned RECIP_PARTS = 2;
  localparam int unsigned RECIP_SLICE_W = (RECIP_W + RECIP_PARTS - 1) / RECIP_PARTS;
  localparam int unsigned PRODUCT_W = VALUE_W + RECIP_SHIFT;

  typedef logic [ENTRIES-1:0][RECIP_W-1:0] recip_table_t;

  // Build the reciprocals of the counts, rounded down, with 0 for a count of 0
  function automatic recip_table_t recip_table();
    recip_table_t entry;
    entry[0] = '0;
    for (int unsigned m = 1; m < ENTRIES; m++) entry[m] = RECIP_W'((1 << RECIP_SHIFT) / m);
    return entry;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Take the excess over the served demand and look up the reciprocal. Each
  // slice of the product reads its own copy of both operands, so that no
  // register bit drives more than about ten loads. The copies are kept apart,
  // because synthesis joins equal registers. A negative excess is cleared
  // in the level, not here, to keep its sign off the copies.
  logic [REM_W:0] difference;
  (* keep *) logic [VALUE_W-1:0] excess[RECIP_PARTS];
  (* keep *) logic [RECIP_W-1:0] recip[PARTS];
  logic [1:0] negative;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] carry_out;
  // verilator lint_on UNUSEDSIGNAL

  msk_select_add #(
      .WIDTH(REM_W + 1),
      .SEGMENTS(3)
  ) u_difference (
      .left({remainder[REM_W-1], remainder}),
      .right(~{1'b0, (REM_W)'(served)}),
      .carry_in(1'b1),
      .sum(difference),
      .carry_out(carry_out[0])
  );

  always_ff @(posedge clk) begin
    for (int j = 0; j < RECIP_PARTS; j++) begin
      excess[j] <= difference[VALUE_W-1:0];
    end
    negative[0] <= difference[REM_W];
    for (int i = 0; i < PARTS; i++) recip[i] <= RECIP[count];
  end

  // Multiply by one row for each reciprocal bit and reduce the rows to two.
  // Each slice of a row reads the copies that belong to it.
  logic [RECIP_W-1:0][PRODUCT_W-1:0] row;
  logic [PRODUCT_W-1:0] row_sum;
  logic [PRODUCT_W-1:0] row_carry;

  for (genvar b = 0; b < RECIP_W; b++) begin : g_row
    logic [VALUE_W-1:0] masked;

    for (genvar k = 0; k < VALUE_W; k++) begin : g_bit
      assign masked[k] = excess[b/RECIP_SLICE_W][k] & recip[k/SLICE_W][b];
    end

    assign row[b] = PRODUCT_W'(masked) << b;
  end

  msk_csa_tree #(
      .ROWS (RECIP_W),
      .WIDTH(PRODUCT_W)
  ) u_csa (
      .rows (row),
      .sum  (row_sum),
      .carry(row_carry)
  );

  // Add the rows and drop the reciprocal's fraction
  logic [PRODUCT_W-1:0] product_sum;
  logic [PRODUCT_W-1:0] product_carry;
  logic [PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    product_sum   <= row_sum;
    product_carry <= row_carry;
    negative[1]   <= negative[0];
  end

  msk_select_add #(
      .WIDTH(PRODUCT_W),
      .SEGMENTS(2)
  ) u_product (
      .left(product_sum),
      .right(product_carry),
      .carry_in(1'b0),
      .sum(product),
      .carry_out(carry_out[1])
  );

  always_ff @(posedge clk) begin
    level <= negative[1] ? '0 : VALUE_W'(product >> RECIP_SHIFT);
  end

endmodule
