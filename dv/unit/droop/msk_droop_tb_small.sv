// Droop response testbench, small build

module msk_droop_tb_small;

  msk_droop_tb #(
      .NUM_CORES(16),
      .NUM_RAILS(2)
  ) u_tb ();

endmodule
