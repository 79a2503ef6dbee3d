// Capping period timer

module msk_cap_period
  import msk_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic start
);

  localparam int unsigned PHASE_W = $clog2(PERIOD_CYCLES);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PERIOD_CYCLES - 1);

  logic running_q;
  logic [PHASE_W-1:0] phase_q;
  logic start_q;

  // Count the period, restart on enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      phase_q   <= '0;
      start_q   <= 1'b0;
    end else if (!enable) begin
      running_q <= 1'b0;
      phase_q   <= '0;
      start_q   <= 1'b0;
    end else begin
      running_q <= 1'b1;
      start_q   <= !running_q || (phase_q == LAST_PHASE);
      if (!running_q || (phase_q == LAST_PHASE)) begin
        phase_q <= '0;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  assign start = start_q && enable;

endmodule
