// Pipelined maximum of a vector

module msk_seq_max_tree #(
    parameter int unsigned NUM_INPUTS = 8,
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_INPUTS-1:0][WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  localparam int unsigned STAGES = $clog2(NUM_INPUTS);

  // One compare-select level per register stage
  logic [WIDTH-1:0] node[STAGES+1][NUM_INPUTS];

  for (genvar index = 0; index < NUM_INPUTS; index++) begin : g_input
    assign node[0][index] = in[index];
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned NODES = NUM_INPUTS >> (stage + 1);

    for (genvar index = 0; index < NUM_INPUTS; index++) begin : g_node
      if (index < NODES) begin : g_max
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            node[stage+1][index] <= '0;
          end else if (node[stage][2*index] > node[stage][2*index+1]) begin
            node[stage+1][index] <= node[stage][2*index];
          end else begin
            node[stage+1][index] <= node[stage][2*index+1];
          end
        end
      end else begin : g_unused
        assign node[stage+1][index] = '0;
      end
    end
  end

  assign out = node[STAGES][0];

endmodule
