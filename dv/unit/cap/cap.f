rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_temp_if.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_railstate_if.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_csa_multiply.sv
rtl/common/msk_select_add.sv
rtl/cap/msk_cap_period.sv
rtl/cap/msk_cap_pi.sv
rtl/cap/msk_capping_loop.sv
rtl/checkers/msk_capping_loop_chk.sv
rtl/checkers/msk_cap_pi_chk.sv
dv/unit/cap/msk_cap_tb.sv
dv/unit/cap/msk_cap_tb_large.sv
dv/unit/cap/msk_cap_tb_small.sv
