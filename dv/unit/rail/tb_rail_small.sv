// Rail model testbench, small build

module tb_rail_small;
  tb_rail #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) tb ();
endmodule
