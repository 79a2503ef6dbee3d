// Sequencer testbench, small build

module msk_seq_tb_small;

  msk_seq_tb #(
      .NUM_CORES(16),
      .NUM_RAILS(2)
  ) u_tb ();

endmodule
