// Capping loop testbench, small build

module msk_cap_tb_small;
  msk_cap_tb #(
      .NUM_CORES(16),
      .NUM_RAILS(2)
  ) u_tb ();
endmodule
