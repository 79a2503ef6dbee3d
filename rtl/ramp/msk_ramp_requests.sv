// Ramp request steps of one rail

module msk_ramp_requests
  import msk_pkg::*;
#(
    parameter int unsigned NUM_REQ = 24
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQ-1:0] req,
    input level_t [NUM_REQ-1:0] from_level,
    input level_t [NUM_REQ-1:0] to_level,
    input logic [NUM_REQ-1:0] full,
    input logic [NUM_REQ-1:0] grant,
    input current_t [NUM_LEVELS-1:0] ramp_step,
    output logic [NUM_REQ-1:0] candidate,
    output current_t [NUM_REQ-1:0] step
);

  current_t [NUM_REQ-1:0] to_step_q;
  current_t [NUM_REQ-1:0] from_step_q;
  logic [NUM_REQ-1:0][CURRENT_W:0] difference;
  current_t [NUM_REQ-1:0] step_q;
  logic [NUM_REQ-1:0] seen_q;
  logic [NUM_REQ-1:0] ready_q;

  // Look up both levels
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_REQ; k++) begin
      to_step_q[k]   <= ramp_step[to_level[k]];
      from_step_q[k] <= full[k] ? '0 : ramp_step[from_level[k]];
    end
  end

  // Subtract, a falling step costs nothing
  always_comb begin
    for (int k = 0; k < NUM_REQ; k++) begin
      difference[k] = {1'b0, to_step_q[k]} - {1'b0, from_step_q[k]};
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_REQ; k++) begin
      step_q[k] <= difference[k][CURRENT_W] ? '0 : difference[k][CURRENT_W-1:0];
    end
  end

  // Follow each request with its step
  // The grant pulse clears both stages, so the two cycles of a request that
  // are still in flight after its grant never count as a new request. A
  // request must also be high in this cycle, so a withdrawal leaves at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q  <= '0;
      ready_q <= '0;
    end else begin
      seen_q  <= req & ~grant;
      ready_q <= seen_q & ~grant;
    end
  end

  assign candidate = ready_q & seen_q & req & ~grant;
  assign step = step_q;

endmodule
