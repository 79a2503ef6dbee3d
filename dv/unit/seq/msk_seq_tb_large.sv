// Sequencer testbench, large build

module msk_seq_tb_large;

  msk_seq_tb #(
      .NUM_CORES(64),
      .NUM_RAILS(8)
  ) u_tb ();

endmodule
