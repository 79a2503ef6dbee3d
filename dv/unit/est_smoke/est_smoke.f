rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_temp_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_est_if.sv
-f rtl/est/msk_est.f
rtl/checkers/msk_power_estimator_chk.sv
dv/unit/est_smoke/msk_est_smoke_tb.sv
dv/unit/est_smoke/msk_est_smoke_large.sv
dv/unit/est_smoke/msk_est_smoke_small.sv
