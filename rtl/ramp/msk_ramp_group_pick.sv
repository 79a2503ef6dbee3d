// Round-robin pick within one requester class

module msk_ramp_group_pick
  import msk_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [WIDTH-1:0] eligible,
    input logic [WIDTH-1:0] ahead_mask,
    input current_t [WIDTH-1:0] step,
    output logic found,
    output logic found_ahead,
    output logic [WIDTH-1:0] pick,
    output logic [WIDTH-1:0] above,
    output current_t pick_step
);

  logic [WIDTH-1:0] ahead;
  logic [WIDTH-1:0] pool;
  logic [WIDTH-1:0] first;
  logic [WIDTH-1:0] beyond;
  current_t first_step;

  // Prefer requesters at or after the pointer
  assign ahead = eligible & ahead_mask;
  assign pool  = (|ahead) ? ahead : eligible;

  // Find the first of the pool and the requesters above it
  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int i = 0; i < WIDTH; i++) begin
      first[i] = pool[i] && !passed;
      beyond[i] = passed;
      passed = passed || pool[i];
    end
  end

  always_comb begin
    first_step = '0;
    for (int i = 0; i < WIDTH; i++) begin
      first_step = first_step | (step[i] & {CURRENT_W{first[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      found <= 1'b0;
      found_ahead <= 1'b0;
      pick <= '0;
      above <= '0;
    end else begin
      found <= |eligible;
      found_ahead <= |ahead;
      pick <= first;
      above <= beyond;
    end
  end

  always_ff @(posedge clk) begin
    pick_step <= first_step;
  end

endmodule
