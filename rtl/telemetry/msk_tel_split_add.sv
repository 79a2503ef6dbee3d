// Two-cycle adder with a registered carry

module msk_tel_split_add #(
    parameter int unsigned WIDTH = 80,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [WIDTH-1:0] sum_row,
    input logic [WIDTH-1:0] carry_row,
    output logic [WIDTH-1:0] result
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low;
  logic [LOW_W-1:0] low_q;
  logic low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;
  logic [HIGH_W-1:0] high;

  // Add the low halves and hold the high rows beside them
  msk_tel_add #(
      .WIDTH(LOW_W + 1)
  ) u_low (
      .left({1'b0, sum_row[LOW_W-1:0]}),
      .right({1'b0, carry_row[LOW_W-1:0]}),
      .carry_in(1'b0),
      .sum(low)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q <= '0;
      low_carry_q <= 1'b0;
      high_sum_q <= '0;
      high_carry_q <= '0;
    end else if (enable) begin
      {low_carry_q, low_q} <= low;
      high_sum_q <= sum_row[WIDTH-1:LOW_W];
      high_carry_q <= carry_row[WIDTH-1:LOW_W];
    end
  end

  // Add the high halves with the registered carry
  msk_tel_add #(
      .WIDTH(HIGH_W)
  ) u_high (
      .left(high_sum_q),
      .right(high_carry_q),
      .carry_in(low_carry_q),
      .sum(high)
  );

  assign result = {high, low_q};

endmodule
