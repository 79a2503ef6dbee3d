// Table voltage of the fastest core

module msk_rail_ceiling
  import msk_pkg::*;
#(
    parameter int unsigned LEAVES = 8
) (
    input logic clk,
    input level_t [LEAVES-1:0] in_level,
    input vcode_t [LEAVES-1:0] in_vmin,
    output vcode_t out_vmin
);

  localparam int unsigned LEVELS = $clog2(LEAVES);

  // Each node keeps a ceiling and the table voltage looked up for it
  level_t node_level[LEVELS+1][LEAVES];
  vcode_t node_vmin [LEVELS+1][LEAVES];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_input
    assign node_level[0][leaf] = in_level[leaf];
    assign node_vmin[0][leaf]  = in_vmin[leaf];
  end

  // One compare-select level per register stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (level + 1);

    for (genvar index = 0; index < LEAVES; index++) begin : g_node
      if (index < NODES) begin : g_max
        always_ff @(posedge clk) begin
          if (node_level[level][2*index] > node_level[level][2*index+1]) begin
            node_level[level+1][index] <= node_level[level][2*index];
            node_vmin[level+1][index]  <= node_vmin[level][2*index];
          end else begin
            node_level[level+1][index] <= node_level[level][2*index+1];
            node_vmin[level+1][index]  <= node_vmin[level][2*index+1];
          end
        end
      end else begin : g_unused
        assign node_level[level+1][index] = '0;
        assign node_vmin[level+1][index]  = '0;
      end
    end
  end

  assign out_vmin = node_vmin[LEVELS][0];

endmodule
