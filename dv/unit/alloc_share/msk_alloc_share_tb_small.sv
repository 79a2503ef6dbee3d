// Allocator share step testbench, small build

module msk_alloc_share_tb_small;
  msk_alloc_share_tb #(
      .NUM_CORES(16),
      .NUM_RAILS(2)
  ) tb ();
endmodule
