rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_droop_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_status_if.sv
rtl/droop/msk_droop_core.sv
rtl/droop/msk_droop_response.sv
rtl/checkers/msk_droop_response_chk.sv
dv/unit/droop/msk_droop_tb.sv
dv/unit/droop/msk_droop_tb_small.sv
