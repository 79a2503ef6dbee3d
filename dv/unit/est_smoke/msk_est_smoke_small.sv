// Estimator smoke test, small build

module msk_est_smoke_small;

  msk_est_smoke_tb #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) u_tb ();

endmodule
