rtl/pkg/msk_pkg.sv
rtl/regs/msk_regmap_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_temp_if.sv
rtl/if/msk_droop_if.sv
rtl/if/msk_rampstat_if.sv
rtl/if/msk_telread_if.sv
rtl/telemetry/msk_tel_add.sv
rtl/telemetry/msk_tel_split_add.sv
rtl/common/msk_csa_tree.sv
rtl/telemetry/msk_tel_cycles.sv
rtl/telemetry/msk_tel_lane.sv
rtl/telemetry/msk_tel_energy.sv
rtl/telemetry/msk_tel_read.sv
rtl/telemetry/msk_telemetry.sv
rtl/checkers/msk_telemetry_chk.sv
dv/unit/tel/tb_tel.sv
dv/unit/tel/tb_tel_large.sv
dv/unit/tel/tb_tel_small.sv
dv/unit/tel/tb_tel_narrow.sv
