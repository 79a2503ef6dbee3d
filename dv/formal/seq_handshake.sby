[tasks]
two_rails
small_build

[options]
mode prove

[engines]
abc pdr

[script]
two_rails: read_slang -D SEQ_HANDSHAKE --top msk_seq_formal msk_pkg.sv msk_cfg_if.sv msk_target_if.sv msk_cap_if.sv msk_ramp_if.sv msk_opstate_if.sv msk_status_if.sv msk_seq_max_tree.sv msk_seq_handshake.sv msk_seq_clk_channel.sv msk_seq_vreg_channel.sv msk_seq_rail.sv msk_opp_sequencer.sv msk_seq_formal.sv
small_build: read_slang -D SEQ_HANDSHAKE -G NUM_CORES=16 -G NUM_RAILS=2 --top msk_seq_formal msk_pkg.sv msk_cfg_if.sv msk_target_if.sv msk_cap_if.sv msk_ramp_if.sv msk_opstate_if.sv msk_status_if.sv msk_seq_max_tree.sv msk_seq_handshake.sv msk_seq_clk_channel.sv msk_seq_vreg_channel.sv msk_seq_rail.sv msk_opp_sequencer.sv msk_seq_formal.sv
prep -top msk_seq_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/if/msk_cfg_if.sv
../../rtl/if/msk_target_if.sv
../../rtl/if/msk_cap_if.sv
../../rtl/if/msk_ramp_if.sv
../../rtl/if/msk_opstate_if.sv
../../rtl/if/msk_status_if.sv
../../rtl/seq/msk_seq_max_tree.sv
../../rtl/seq/msk_seq_handshake.sv
../../rtl/seq/msk_seq_clk_channel.sv
../../rtl/seq/msk_seq_vreg_channel.sv
../../rtl/seq/msk_seq_rail.sv
../../rtl/seq/msk_opp_sequencer.sv
msk_seq_formal.sv
