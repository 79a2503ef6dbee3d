// Demand scan testbench, large build

module msk_alloc_scan_tb_large;
  msk_alloc_scan_tb #(
      .NUM_CORES (64),
      .NUM_RAILS (8),
      .NUM_EVENTS(16)
  ) tb ();
endmodule
