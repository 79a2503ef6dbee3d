// Estimator testbench, small build

module tb_est_small;
  tb_est #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) tb ();
endmodule
