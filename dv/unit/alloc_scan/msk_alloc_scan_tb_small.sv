// Demand scan testbench, small build

module msk_alloc_scan_tb_small;
  msk_alloc_scan_tb #(
      .NUM_CORES (16),
      .NUM_RAILS (2),
      .NUM_EVENTS(8)
  ) tb ();
endmodule
