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
  localparam int unsigned PART_W = SLICE_W + RECIP_W;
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

  // Take the excess over the served demand and look up the reciprocal
  logic signed [REM_W:0] difference;
  logic [VALUE_W-1:0] excess;
  logic [RECIP_W-1:0] recip;

  assign difference = $signed({remainder[REM_W-1], remainder}) - $signed({1'b0, (REM_W)'(served)});

  always_ff @(posedge clk) begin
    excess <= difference[REM_W] ? '0 : difference[VALUE_W-1:0];
    recip  <= RECIP[count];
  end

  // Multiply in parts
  logic [PART_W-1:0] part[PARTS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTS; i++) begin
      part[i] <= PART_W'(SLICE_W'(excess >> (i * SLICE_W))) * PART_W'(recip);
    end
  end

  // Add the parts and drop the reciprocal's fraction
  logic [PRODUCT_W-1:0] row[PARTS];
  logic [PRODUCT_W-1:0] row_sum;
  logic [PRODUCT_W-1:0] row_carry;

  for (genvar i = 0; i < PARTS; i++) begin : g_row
    assign row[i] = PRODUCT_W'(part[i]) << (i * SLICE_W);
  end

  msk_alloc_share_csa #(
      .COUNT(PARTS),
      .WIDTH(PRODUCT_W)
  ) u_csa (
      .operand(row),
      .sum(row_sum),
      .carry(row_carry)
  );

  always_ff @(posedge clk) begin
    level <= VALUE_W'((row_sum + row_carry) >> RECIP_SHIFT);
  end

endmodule
