// Rail and package sum tree

module msk_alloc_railsum #(
    parameter int unsigned NUM_CORES = 64,
    parameter int unsigned NUM_RAILS = 8,
    parameter int unsigned IN_W = 24,
    localparam int unsigned RAIL_LEVELS = $clog2(NUM_CORES / NUM_RAILS),
    localparam int unsigned PKG_LEVELS = $clog2(NUM_RAILS),
    localparam int unsigned RAIL_SUM_W = IN_W + RAIL_LEVELS,
    localparam int unsigned PKG_SUM_W = RAIL_SUM_W + PKG_LEVELS
) (
    input logic clk,
    input logic [IN_W-1:0] in_value[NUM_CORES],
    output logic [RAIL_SUM_W-1:0] rail_sum[NUM_RAILS],
    output logic [RAIL_SUM_W-1:0] rail_lead[NUM_RAILS],
    output logic [PKG_SUM_W-1:0] total
);

  localparam int unsigned LEVELS = RAIL_LEVELS + PKG_LEVELS;

  // One registered adder level per tree level
  logic [PKG_SUM_W-1:0] node[LEVELS+1][NUM_CORES];
  logic [RAIL_SUM_W-1:0] rail_delay[PKG_LEVELS+1][NUM_RAILS];

  always_comb begin
    for (int i = 0; i < NUM_CORES; i++) begin
      node[0][i] = PKG_SUM_W'(in_value[i]);
    end
  end

  for (genvar lv = 0; lv < LEVELS; lv++) begin : g_level
    localparam int unsigned WIDTH = NUM_CORES >> (lv + 1);
    always_ff @(posedge clk) begin
      for (int i = 0; i < WIDTH; i++) begin
        node[lv+1][i] <= node[lv][2*i] + node[lv][2*i+1];
      end
      for (int i = WIDTH; i < NUM_CORES; i++) begin
        node[lv+1][i] <= '0;
      end
    end
  end

  // Align the rail sums with the package total
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_delay[0][r] = node[RAIL_LEVELS][r][RAIL_SUM_W-1:0];
    end
  end

  for (genvar lv = 0; lv < PKG_LEVELS; lv++) begin : g_align
    always_ff @(posedge clk) begin
      rail_delay[lv+1] <= rail_delay[lv];
    end
  end

  assign rail_sum = rail_delay[PKG_LEVELS];
  assign total = node[LEVELS][0];

  // Give the rail sums one cycle ahead as well, so that a user can register
  // them next to its own logic. A single rail has no alignment register, so
  // its lead is the last adder level before its register.
  if (PKG_LEVELS > 0) begin : g_lead_delay
    assign rail_lead = rail_delay[PKG_LEVELS-1];
  end else begin : g_lead_adder
    always_comb begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_lead[r] = RAIL_SUM_W'(node[RAIL_LEVELS-1][2*r] + node[RAIL_LEVELS-1][2*r+1]);
      end
    end
  end

endmodule
