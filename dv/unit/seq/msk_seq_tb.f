rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_status_if.sv
-f rtl/seq/msk_seq.f
rtl/checkers/msk_opp_sequencer_chk.sv
dv/unit/seq/msk_seq_tb_device.sv
dv/unit/seq/msk_seq_tb.sv
dv/unit/seq/msk_seq_tb_small.sv
dv/unit/seq/msk_seq_tb_large.sv
