// Thermal testbench, large build

module tb_therm_large;
  tb_therm #(.NUM_CORES(64)) tb ();
endmodule
