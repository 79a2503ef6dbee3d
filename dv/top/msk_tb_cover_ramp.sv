// Ramp limiter cover points

module msk_tb_cover_ramp #(
    parameter int unsigned NUM_REQ = 24
) (
    input logic clk,
    input logic rst_n,
    input logic any_aged,
    input logic slot_free,
    input logic [NUM_REQ-1:0] candidate,
    input logic [NUM_REQ-1:0] old,
    input logic [NUM_REQ-1:0] fits
);

  // Aged request holding back a younger one that fits
  c_ramp_age_holds :
  cover property (@(posedge clk) disable iff (!rst_n)
      any_aged && slot_free && |(candidate & ~old & fits));

endmodule

bind msk_ramp_rail msk_tb_cover_ramp #(
    .NUM_REQ(NUM_REQ)
) u_tb_cover_ramp (
    .clk(clk),
    .rst_n(rst_n),
    .any_aged(any_aged),
    .slot_free(slot_free),
    .candidate(candidate),
    .old(old),
    .fits(fits)
);
