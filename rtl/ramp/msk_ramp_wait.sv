// Ramp wait statistics of one rail

module msk_ramp_wait
  import msk_pkg::*;
#(
    parameter int unsigned NUM_REQ = 24
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQ-1:0] req,
    input logic [NUM_REQ-1:0] grant,
    input timer_t age_limit,
    output logic [NUM_REQ-1:0] old,
    output logic [RAMP_WAIT_W-1:0] waiting,
    output timer_t longest_wait
);

  logic [NUM_REQ-1:0] pending;
  timer_t [NUM_REQ-1:0] wait_q;
  logic [NUM_REQ-1:0] old_q;
  timer_t granted_wait;
  timer_t granted_wait_q;
  logic granted_q;
  timer_t longest_q;
  logic [RAMP_WAIT_W-1:0] pending_count;
  logic [RAMP_WAIT_W-1:0] waiting_q;

  assign pending = req & ~grant;

  // Count each request's wait, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int k = 0; k < NUM_REQ; k++) begin
        if (!pending[k]) begin
          wait_q[k] <= '0;
        end else if (wait_q[k] != '1) begin
          wait_q[k] <= wait_q[k] + 1'b1;
        end
      end
    end
  end

  // Mark the requests past the age limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_q <= '0;
    end else begin
      for (int k = 0; k < NUM_REQ; k++) begin
        old_q[k] <= pending[k] && wait_q[k] >= age_limit;
      end
    end
  end

  // Take the granted request's wait
  always_comb begin
    granted_wait = '0;
    for (int k = 0; k < NUM_REQ; k++) begin
      granted_wait = granted_wait | (wait_q[k] & {TIMER_W{grant[k]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
      granted_wait_q <= '0;
    end else begin
      granted_q <= |grant;
      granted_wait_q <= granted_wait;
    end
  end

  // Keep the longest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      longest_q <= '0;
    end else if (granted_q && granted_wait_q > longest_q) begin
      longest_q <= granted_wait_q;
    end
  end

  // Count the waiting requests
  msk_ramp_count #(
      .NUM_BITS(NUM_REQ),
      .WIDTH(RAMP_WAIT_W)
  ) u_count (
      .bits (pending),
      .count(pending_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= pending_count;
    end
  end

  assign old = old_q;
  assign waiting = waiting_q;
  assign longest_wait = longest_q;

endmodule
