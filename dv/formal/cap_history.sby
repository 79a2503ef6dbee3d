[options]
mode prove

[engines]
abc pdr

[script]
read_slang msk_pkg.sv msk_cfg_if.sv msk_est_if.sv msk_temp_if.sv msk_budget_if.sv msk_status_if.sv msk_railstate_if.sv msk_csa_tree.sv msk_csa_multiply.sv msk_select_add.sv msk_cap_period.sv msk_cap_pi.sv msk_capping_loop.sv msk_cap_history_formal.sv --top msk_cap_history_formal
prep -top msk_cap_history_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/if/msk_cfg_if.sv
../../rtl/if/msk_est_if.sv
../../rtl/if/msk_temp_if.sv
../../rtl/if/msk_budget_if.sv
../../rtl/if/msk_status_if.sv
../../rtl/if/msk_railstate_if.sv
../../rtl/common/msk_csa_tree.sv
../../rtl/common/msk_csa_multiply.sv
../../rtl/common/msk_select_add.sv
../../rtl/cap/msk_cap_period.sv
../../rtl/cap/msk_cap_pi.sv
../../rtl/cap/msk_capping_loop.sv
msk_cap_history_formal.sv
