// Capping loop testbench, large build

module msk_cap_tb_large;
  msk_cap_tb #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .BUILD_NAME("large")
  ) u_tb ();
endmodule
