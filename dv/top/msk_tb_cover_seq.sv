// Sequencer cover points

module msk_tb_cover_seq #(
    parameter int unsigned RAIL_CORES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_volt,
    input logic init_clock,
    input logic freq_down,
    input logic volt_up,
    input logic freq_up,
    input logic volt_down,
    input logic vreg_idle,
    input logic rail_fault,
    input logic [RAIL_CORES-1:0] clk_req,
    input logic [RAIL_CORES-1:0] core_fault
);

  logic vreg_idle_q;
  logic rail_fault_q;
  logic [RAIL_CORES-1:0] clk_req_q;
  logic [RAIL_CORES-1:0] core_fault_q;
  logic volt_ack;
  logic volt_fault;
  logic clk_ack;
  logic clk_fault;

  // Register the handshake state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vreg_idle_q <= 1'b1;
      rail_fault_q <= 1'b0;
      clk_req_q <= '0;
      core_fault_q <= '0;
    end else begin
      vreg_idle_q <= vreg_idle;
      rail_fault_q <= rail_fault;
      clk_req_q <= clk_req;
      core_fault_q <= core_fault;
    end
  end

  // Decode the handshake outcomes
  assign volt_ack = vreg_idle && !vreg_idle_q && !rail_fault;
  assign volt_fault = rail_fault && !rail_fault_q;
  assign clk_ack = |(clk_req_q & ~clk_req & ~core_fault);
  assign clk_fault = |(core_fault & ~core_fault_q);

  // Regulator handshakes
  c_seq_init_volt_ack :
  cover property (@(posedge clk) disable iff (!rst_n) init_volt && volt_ack);
  c_seq_init_volt_fault :
  cover property (@(posedge clk) disable iff (!rst_n) init_volt && volt_fault);
  c_seq_volt_up_ack :
  cover property (@(posedge clk) disable iff (!rst_n) volt_up && volt_ack);
  c_seq_volt_up_fault :
  cover property (@(posedge clk) disable iff (!rst_n) volt_up && volt_fault);
  c_seq_volt_down_ack :
  cover property (@(posedge clk) disable iff (!rst_n) volt_down && volt_ack);
  c_seq_volt_down_fault :
  cover property (@(posedge clk) disable iff (!rst_n) volt_down && volt_fault);

  // Clock handshakes
  c_seq_init_clock_ack :
  cover property (@(posedge clk) disable iff (!rst_n) init_clock && clk_ack);
  c_seq_init_clock_fault :
  cover property (@(posedge clk) disable iff (!rst_n) init_clock && clk_fault);
  c_seq_freq_down_ack :
  cover property (@(posedge clk) disable iff (!rst_n) freq_down && clk_ack);
  c_seq_freq_down_fault :
  cover property (@(posedge clk) disable iff (!rst_n) freq_down && clk_fault);
  c_seq_freq_up_ack :
  cover property (@(posedge clk) disable iff (!rst_n) freq_up && clk_ack);
  c_seq_freq_up_fault :
  cover property (@(posedge clk) disable iff (!rst_n) freq_up && clk_fault);

endmodule

bind msk_seq_rail msk_tb_cover_seq #(
    .RAIL_CORES(RAIL_CORES)
) u_tb_cover_seq (
    .clk(clk),
    .rst_n(rst_n),
    .init_volt(mode == MODE_INIT_VOLT),
    .init_clock(mode == MODE_INIT_CLOCK),
    .freq_down(running && phase == PH_FREQ_DOWN),
    .volt_up(running && phase == PH_VOLT_UP),
    .freq_up(running && phase == PH_FREQ_UP),
    .volt_down(running && phase == PH_VOLT_DOWN),
    .vreg_idle(vreg_idle),
    .rail_fault(rail_fault),
    .clk_req(clk_req),
    .core_fault(core_fault)
);
