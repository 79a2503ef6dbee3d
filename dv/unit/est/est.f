rtl/pkg/msk_pkg.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_railstate_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_temp_if.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_csa_multiply.sv
rtl/est/msk_est_split_add.sv
rtl/est/msk_est_bank.sv
rtl/est/msk_est_core_pipe.sv
rtl/est/msk_est_lane.sv
rtl/est/msk_est_leakage.sv
rtl/est/msk_est_recip.sv
rtl/est/msk_est_fsum.sv
rtl/est/msk_est_vsum.sv
rtl/est/msk_est_window.sv
rtl/est/msk_power_estimator.sv
rtl/checkers/msk_power_estimator_chk.sv
dv/unit/est/tb_est.sv
dv/unit/est/tb_est_large.sv
dv/unit/est/tb_est_small.sv
