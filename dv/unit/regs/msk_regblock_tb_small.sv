// Register block testbench, small build

module msk_regblock_tb_small;

  msk_regblock_tb #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8),
      .BUILD_NAME("small")
  ) u_tb ();

endmodule
