rtl/pkg/msk_pkg.sv
rtl/regs/msk_regmap_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_rampstat_if.sv
rtl/ramp/msk_ramp_bucket.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_select_add.sv
rtl/common/msk_csa_multiply.sv
rtl/ramp/msk_ramp_count.sv
rtl/ramp/msk_ramp_group_pick.sv
rtl/ramp/msk_ramp_requests.sv
rtl/ramp/msk_ramp_slots.sv
rtl/ramp/msk_ramp_wait.sv
rtl/ramp/msk_ramp_rail.sv
rtl/ramp/msk_ramp_limiter.sv
rtl/checkers/msk_ramp_limiter_chk.sv
dv/unit/ramp/tb_ramp.sv
dv/unit/ramp/tb_ramp_large.sv
dv/unit/ramp/tb_ramp_small.sv
