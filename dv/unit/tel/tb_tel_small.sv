// Telemetry testbench, small build

module tb_tel_small;
  tb_tel #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) tb ();
endmodule
