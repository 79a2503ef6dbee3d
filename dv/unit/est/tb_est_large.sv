// Estimator testbench, large build

module tb_est_large;
  tb_est #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) tb ();
endmodule
