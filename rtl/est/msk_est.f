rtl/common/msk_csa_tree.sv
rtl/common/msk_csa_multiply.sv
rtl/est/msk_est_split_add.sv
rtl/est/msk_est_window.sv
rtl/est/msk_est_vsum.sv
rtl/est/msk_est_recip.sv
rtl/est/msk_est_fsum.sv
rtl/est/msk_est_leakage.sv
rtl/est/msk_est_lane.sv
rtl/est/msk_est_core_pipe.sv
rtl/est/msk_est_bank.sv
rtl/est/msk_power_estimator.sv
