rtl/seq/msk_seq_max_tree.sv
rtl/seq/msk_seq_handshake.sv
rtl/seq/msk_seq_clk_channel.sv
rtl/seq/msk_seq_vreg_channel.sv
rtl/seq/msk_seq_rail.sv
rtl/seq/msk_opp_sequencer.sv
