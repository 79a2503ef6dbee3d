// Frequency reciprocal divider

module msk_est_unit_recip
  import msk_pkg::*;
#(
    parameter int unsigned QUOTIENT_W = 17
) (
    input logic clk,
    input logic rst_n,

    input logic  start,
    input freq_t favg,

    output logic busy,
    output logic [QUOTIENT_W-1:0] quotient
);

  localparam int unsigned STEP_W = $clog2(QUOTIENT_W);
  localparam int unsigned TRIAL_W = FREQ_W + 1;
  localparam int unsigned DIVIDEND_W = FREQ_FRAC + FREQ_INV_FRAC;
  localparam freq_t DIVISOR_MIN = freq_t'(1 << (FREQ_FRAC - 1));
  localparam freq_t DIVIDEND_HIGH = freq_t'(1 << (DIVIDEND_W - QUOTIENT_W));

  // The quotient fits QUOTIENT_W bits only if the dividend bits above it are
  // already below the smallest divisor. Every dividend bit brought down is 0.
  if ((1 << (DIVIDEND_W - QUOTIENT_W)) >= (1 << (FREQ_FRAC - 1))) begin : g_bad_dividend
    $error("frequency reciprocal does not fit the quotient width");
  end

  logic [STEP_W-1:0] step;
  freq_t divisor;
  freq_t remainder;
  logic [TRIAL_W-1:0] trial;
  logic [TRIAL_W:0] difference;
  logic fits;

  // Bring down a zero dividend bit and try the divisor
  assign trial = {remainder, 1'b0};
  assign difference = {1'b0, trial} - {2'b00, divisor};
  assign fits = !difference[TRIAL_W];

  // Count quotient bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (start) begin
      busy <= 1'b1;
      step <= STEP_W'(QUOTIENT_W - 1);
    end else if (busy) begin
      busy <= step != '0;
      step <= step - STEP_W'(1);
    end
  end

  // Restoring division, one bit per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      divisor   <= (favg < DIVISOR_MIN) ? DIVISOR_MIN : favg;
      remainder <= DIVIDEND_HIGH;
    end else if (busy) begin
      remainder <= fits ? difference[FREQ_W-1:0] : trial[FREQ_W-1:0];
      quotient  <= {quotient[QUOTIENT_W-2:0], fits};
    end
  end

endmodule
