[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -G SCALE_WIDTH=1 -G ENERGY_INT_WIDTH=8 --top msk_tel_energy_formal msk_pkg.sv msk_regmap_pkg.sv msk_cfg_if.sv msk_est_if.sv msk_idle_if.sv msk_target_if.sv msk_temp_if.sv msk_droop_if.sv msk_rampstat_if.sv msk_telread_if.sv msk_tel_add.sv msk_csa_tree.sv msk_tel_split_add.sv msk_tel_lane.sv msk_tel_energy.sv msk_tel_cycles.sv msk_tel_read.sv msk_telemetry.sv msk_tel_energy_formal.sv
prep -top msk_tel_energy_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/regs/msk_regmap_pkg.sv
../../rtl/if/msk_cfg_if.sv
../../rtl/if/msk_est_if.sv
../../rtl/if/msk_idle_if.sv
../../rtl/if/msk_target_if.sv
../../rtl/if/msk_temp_if.sv
../../rtl/if/msk_droop_if.sv
../../rtl/if/msk_rampstat_if.sv
../../rtl/if/msk_telread_if.sv
../../rtl/telemetry/msk_tel_add.sv
../../rtl/common/msk_csa_tree.sv
../../rtl/telemetry/msk_tel_split_add.sv
../../rtl/telemetry/msk_tel_lane.sv
../../rtl/telemetry/msk_tel_energy.sv
../../rtl/telemetry/msk_tel_cycles.sv
../../rtl/telemetry/msk_tel_read.sv
../../rtl/telemetry/msk_telemetry.sv
msk_tel_energy_formal.sv
