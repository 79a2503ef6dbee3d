// Register block testbench, large build

module msk_regblock_tb_large;

  msk_regblock_tb #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16),
      .BUILD_NAME("large")
  ) u_tb ();

endmodule
