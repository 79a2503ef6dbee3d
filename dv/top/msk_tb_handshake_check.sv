// Device handshake checker

module msk_tb_handshake_check
  import msk_tb_pkg::*;
#(
    parameter string DEVICE = "vreg",
    parameter int unsigned INDEX = 0,
    parameter int unsigned CODE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic ack,
    input logic [CODE_W-1:0] code,
    input int unsigned timeout
);

  int unsigned waited;
  bit ack_seen;

  // Count the cycles of the open request
  always @(posedge clk) begin
    if (!rst_n) begin
      waited   <= 0;
      ack_seen <= 1'b0;
    end else if (req) begin
      waited <= waited + 1;
      if (ack) ack_seen <= 1'b1;
    end else begin
      waited   <= 0;
      ack_seen <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if (req && !$past(req) && ack) begin
        report_error($sformatf("%s %0d: request raised while acknowledge is high", DEVICE, INDEX));
      end
      if (req && $past(req) && !ack_seen && code != $past(code)) begin
        report_error($sformatf("%s %0d: code changed before acknowledge", DEVICE, INDEX));
      end
      if (!req && $past(req) && !ack_seen && waited < timeout) begin
        report_error($sformatf("%s %0d: request dropped after %0d cycles with no acknowledge",
                               DEVICE, INDEX, waited));
      end
    end
  end

endmodule
