// Thermal testbench, small build

module tb_therm_small;
  tb_therm #(.NUM_CORES(16)) tb ();
endmodule
