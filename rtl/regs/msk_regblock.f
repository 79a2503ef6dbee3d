rtl/pkg/msk_pkg.sv
rtl/regs/msk_regmap_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_temp_if.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_railstate_if.sv
rtl/if/msk_droop_if.sv
rtl/if/msk_rampstat_if.sv
rtl/if/msk_telread_if.sv
rtl/regs/msk_regs_apb.sv
rtl/regs/msk_regs_config.sv
rtl/regs/msk_regs_tables.sv
rtl/regs/msk_regs_status.sv
rtl/regs/msk_regs_obs_pipe.sv
rtl/regs/msk_regs_obs.sv
rtl/regs/msk_regs_units.sv
rtl/regs/msk_regs_obs_units.sv
rtl/regs/msk_regs_telread.sv
rtl/regs/msk_regblock.sv
