// Droop response cover points

module msk_tb_cover_droop
  import msk_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   escalate,
    input level_t cap,
    input level_t cap_next
);

  // Escalation down to level 0
  c_droop_escalate_to_zero :
  cover property (@(posedge clk) disable iff (!rst_n) escalate && cap != '0 && cap_next == '0);

endmodule

bind msk_droop_core msk_tb_cover_droop u_tb_cover_droop (
    .clk(clk),
    .rst_n(rst_n),
    .escalate(escalate),
    .cap(cap_q),
    .cap_next(cap_escalated)
);
