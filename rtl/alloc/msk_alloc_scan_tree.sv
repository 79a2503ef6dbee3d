// Demand scan sum tree

module msk_alloc_scan_tree #(
    parameter  int unsigned COUNT  = 64,
    parameter  int unsigned IN_W   = 24,
    localparam int unsigned LEVELS = $clog2(COUNT),
    localparam int unsigned OUT_W  = IN_W + LEVELS
) (
    input logic clk,
    input logic [IN_W-1:0] in_value[COUNT],
    output logic [OUT_W-1:0] total
);

  // Node i adds nodes 2i and 2i+1, and nodes from COUNT up are the inputs,
  // so every level is one registered adder and the root is node 1.
  logic [OUT_W-1:0] node[1:COUNT-1];

  always_ff @(posedge clk) begin
    for (int i = 1; i < COUNT; i++) begin
      if (2 * i >= COUNT) begin
        node[i] <= OUT_W'(in_value[2*i-COUNT]) + OUT_W'(in_value[2*i+1-COUNT]);
      end else begin
        node[i] <= node[2*i] + node[2*i+1];
      end
    end
  end

  assign total = node[1];

endmodule
