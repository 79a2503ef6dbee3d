// Ramp limiter testbench, small build

module tb_ramp_small;
  tb_ramp #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) tb ();
endmodule
