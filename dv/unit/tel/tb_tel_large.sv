// Telemetry testbench, large build

module tb_tel_large;
  tb_tel #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) tb ();
endmodule
