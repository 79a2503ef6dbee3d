// Idle state machine checker of one core, for the rules the ports do not show

module msk_idle_core_chk (
    input logic clk,
    input logic rst_n,
    input logic critical,
    input logic in_wake,
    input logic ramp_next,
    input logic switch_q,
    input logic switch_next
);

  // A wake starts when a core outside the wake states moves to a ramp request state
  no_wake_start_while_critical :
  assert property (@(posedge clk) disable iff (!rst_n) !in_wake && ramp_next |-> !critical)
  else $error("wake started under a critical shutdown");

  no_switch_closing_while_critical :
  assert property (@(posedge clk) disable iff (!rst_n) !switch_q && switch_next |-> !critical)
  else $error("power switch closing under a critical shutdown");

endmodule

bind msk_idle_core msk_idle_core_chk u_idle_core_chk (
    .clk(clk),
    .rst_n(rst_n),
    .critical(critical),
    .in_wake(in_wake),
    .ramp_next(ramp_next),
    .switch_q(switch_q),
    .switch_next(switch_next)
);
