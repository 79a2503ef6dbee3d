// Reciprocal voltage divider

module msk_est_recip
  import msk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   start,
    input vrail_t vavg,

    output logic   busy,
    output recip_t recip
);

  localparam int unsigned STEP_W = $clog2(RECIP_W);
  localparam int unsigned TRIAL_W = VRAIL_W + 1;
  localparam vrail_t DIVISOR_MIN = VRAIL_W'(RECIP_VMIN);
  localparam vrail_t DIVIDEND_HIGH = VRAIL_W'(RECIP_DIVIDEND >> RECIP_W);
  localparam int unsigned STEP_SLOTS = 1 << STEP_W;
  localparam logic [STEP_SLOTS-1:0] DIVIDEND_LOW = STEP_SLOTS'(RECIP_W'(RECIP_DIVIDEND));

  // The quotient fits RECIP_W bits only if the dividend bits above it are
  // already below the smallest divisor.
  if ((RECIP_DIVIDEND >> RECIP_W) >= 64'(RECIP_VMIN)) begin : g_bad_dividend
    $error("reciprocal dividend does not fit the quotient width");
  end

  logic [STEP_W-1:0] step;
  vrail_t divisor;
  vrail_t remainder;
  logic [TRIAL_W-1:0] trial;
  logic [TRIAL_W:0] difference;
  logic fits;

  // Bring down one dividend bit and try the divisor
  assign trial = {remainder, DIVIDEND_LOW[step]};
  assign difference = {1'b0, trial} - {2'b00, divisor};
  assign fits = !difference[TRIAL_W];

  // Count quotient bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (start) begin
      busy <= 1'b1;
      step <= STEP_W'(RECIP_W - 1);
    end else if (busy) begin
      busy <= step != '0;
      step <= step - STEP_W'(1);
    end
  end

  // Restoring division, one bit per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      divisor   <= (vavg < DIVISOR_MIN) ? DIVISOR_MIN : vavg;
      remainder <= DIVIDEND_HIGH;
    end else if (busy) begin
      remainder <= fits ? difference[VRAIL_W-1:0] : trial[VRAIL_W-1:0];
      recip     <= {recip[RECIP_W-2:0], fits};
    end
  end

endmodule
