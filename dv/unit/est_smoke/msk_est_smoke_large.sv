// Estimator smoke test, large build

module msk_est_smoke_large;

  msk_est_smoke_tb #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) u_tb ();

endmodule
