// Allocator share step testbench, large build

module msk_alloc_share_tb_large;
  msk_alloc_share_tb #(
      .NUM_CORES(64),
      .NUM_RAILS(8)
  ) tb ();
endmodule
