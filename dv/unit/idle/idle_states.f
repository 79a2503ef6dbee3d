rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_temp_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_status_if.sv
rtl/idle/msk_idle_core.sv
rtl/idle/msk_idle_states.sv
rtl/checkers/msk_idle_states_chk.sv
rtl/checkers/msk_idle_core_chk.sv
dv/unit/idle/msk_idle_states_tb.sv
