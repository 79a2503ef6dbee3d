// Two-cycle adder with registered carry select

module msk_tel_split_add #(
    parameter int unsigned WIDTH = 80,
    parameter int unsigned SEGMENTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [WIDTH-1:0] sum_row,
    input logic [WIDTH-1:0] carry_row,
    output logic [WIDTH-1:0] result
);

  localparam int unsigned SEGMENT_W = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  // Each segment is added for both carries in the first cycle, so that the
  // second cycle only passes the carries up through one select per segment.
  logic [SEGMENTS-2:0] carry;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT_W;
    localparam int unsigned HIGH = (LOW + SEGMENT_W < WIDTH) ? LOW + SEGMENT_W : WIDTH;
    localparam int unsigned SIZE = HIGH - LOW;

    if (segment == 0) begin : g_low
      logic [SIZE:0] low;
      logic [SIZE-1:0] low_q;
      logic low_carry_q;

      // Add the lowest segment
      assign low = {1'b0, sum_row[HIGH-1:LOW]} + {1'b0, carry_row[HIGH-1:LOW]};

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          low_q <= '0;
          low_carry_q <= 1'b0;
        end else if (enable) begin
          {low_carry_q, low_q} <= low;
        end
      end

      assign result[HIGH-1:LOW] = low_q;
      assign carry[segment] = low_carry_q;
    end else begin : g_high
      // Only the top segment drops its carry out
      localparam int unsigned OUT_W = (segment == SEGMENTS - 1) ? SIZE : SIZE + 1;

      logic [OUT_W-1:0] plain;
      logic [OUT_W-1:0] raised;
      logic [OUT_W-1:0] plain_q;
      logic [OUT_W-1:0] raised_q;

      // Add the segment for either carry from below
      msk_tel_add #(
          .WIDTH(SIZE),
          .SUM_W(OUT_W)
      ) u_add (
          .left  (sum_row[HIGH-1:LOW]),
          .right (carry_row[HIGH-1:LOW]),
          .plain (plain),
          .raised(raised)
      );

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          plain_q  <= '0;
          raised_q <= '0;
        end else if (enable) begin
          plain_q  <= plain;
          raised_q <= raised;
        end
      end

      // Pick the segment by the carry from below
      assign result[HIGH-1:LOW] = carry[segment-1] ? raised_q[SIZE-1:0] : plain_q[SIZE-1:0];

      if (segment < SEGMENTS - 1) begin : g_carry
        assign carry[segment] = carry[segment-1] ? raised_q[SIZE] : plain_q[SIZE];
      end
    end
  end

endmodule
