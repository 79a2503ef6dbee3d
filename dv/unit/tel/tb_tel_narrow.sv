// Telemetry testbench, small build with 16-bit cycle counters

module tb_tel_narrow;
  tb_tel #(
      .NUM_CORES  (16),
      .NUM_RAILS  (2),
      .NUM_EVENTS (8),
      .CYCLE_WIDTH(16)
  ) tb ();
endmodule
