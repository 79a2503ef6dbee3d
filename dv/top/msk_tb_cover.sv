// Top-level cover points

module msk_tb_cover
  import msk_pkg::*;
#(
    parameter int unsigned NUM_CORES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic swap_request,
    input logic window_close,
    input logic window_done,
    input logic [NUM_CORES-1:0] trip,
    input level_t [NUM_CORES-1:0] level,
    input level_t [NUM_CORES-1:0] committed,
    input logic [NUM_CORES-1:0] clk_req
);

  logic computing;
  logic [NUM_CORES-1:0] trip_q;
  logic [NUM_CORES-1:0] moving;
  logic trip_moving;

  // Track the estimate between the window close and its commit
  always_ff @(posedge clk) begin
    if (!rst_n) computing <= 1'b0;
    else if (window_close) computing <= 1'b1;
    else if (window_done) computing <= 1'b0;
  end

  // Find a trip that starts during an op-point transition
  always_ff @(posedge clk) begin
    if (!rst_n) trip_q <= '0;
    else trip_q <= trip;
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      moving[c] = (level[c] != committed[c]) || clk_req[c];
    end
  end

  assign trip_moving = |(trip & ~trip_q & moving);

  // Coefficient swap in each estimate phase
  c_swap_open_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    swap_request && !computing && !window_close && !window_done);
  c_swap_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) swap_request && window_close);
  c_swap_in_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) swap_request && computing && !window_done);
  c_swap_at_commit :
  cover property (@(posedge clk) disable iff (!rst_n) swap_request && window_done);

  // Thermal trip during a transition
  c_trip_mid_transition :
  cover property (@(posedge clk) disable iff (!rst_n) trip_moving);

endmodule

bind msk_pmu msk_tb_cover #(
    .NUM_CORES(NUM_CORES)
) u_tb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .swap_request(u_regblock.u_tables.swap_request),
    .window_close(est.window_close),
    .window_done(est.window_done),
    .trip(temperature.trip),
    .level(opstate.level),
    .committed(opstate.committed),
    .clk_req(unit_clkgen_req)
);
