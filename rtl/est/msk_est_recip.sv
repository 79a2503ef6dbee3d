// Restoring reciprocal divider

module msk_est_recip #(
    parameter int unsigned DIVISOR_W = 16,
    parameter int unsigned QUOTIENT_W = 23,
    parameter longint unsigned DIVISOR_MIN = 1,
    parameter longint unsigned DIVIDEND = 1
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [DIVISOR_W-1:0] divisor_in,

    output logic busy,
    output logic [QUOTIENT_W-1:0] quotient
);

  localparam int unsigned STEP_W = $clog2(QUOTIENT_W);
  localparam int unsigned STEP_SLOTS = 1 << STEP_W;
  localparam logic [DIVISOR_W-1:0] DIVISOR_FLOOR = DIVISOR_W'(DIVISOR_MIN);
  localparam logic [STEP_SLOTS-1:0] DIVIDEND_LOW = STEP_SLOTS'(QUOTIENT_W'(DIVIDEND));

  // The quotient fits only if the dividend above it is below the smallest divisor
  if ((DIVIDEND >> QUOTIENT_W) >= DIVISOR_MIN) begin : g_bad_dividend
    $error("dividend does not fit the quotient width");
  end

  logic [STEP_W-1:0] step;
  logic [DIVISOR_W-1:0] divisor;
  logic [DIVISOR_W-1:0] remainder;
  logic [DIVISOR_W:0] trial;
  logic [DIVISOR_W+1:0] difference;
  logic fits;

  // Bring down one dividend bit and try the divisor
  assign trial = {remainder, DIVIDEND_LOW[step]};
  assign difference = {1'b0, trial} - {2'b00, divisor};
  assign fits = !difference[DIVISOR_W+1];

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
      divisor   <= (divisor_in < DIVISOR_FLOOR) ? DIVISOR_FLOOR : divisor_in;
      remainder <= DIVISOR_W'(DIVIDEND >> QUOTIENT_W);
    end else if (busy) begin
      remainder <= fits ? difference[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
      quotient  <= {quotient[QUOTIENT_W-2:0], fits};
    end
  end

endmodule
