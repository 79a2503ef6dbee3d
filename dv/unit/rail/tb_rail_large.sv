// Rail model testbench, large build

module tb_rail_large;
  tb_rail #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) tb ();
endmodule
