// Ramp limiter testbench, large build

module tb_ramp_large;
  tb_ramp #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) tb ();
endmodule
