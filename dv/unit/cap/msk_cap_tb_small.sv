// Capping loop testbench, small build

module msk_cap_tb_small;
  msk_cap_tb #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .BUILD_NAME("small")
  ) u_tb ();
endmodule
