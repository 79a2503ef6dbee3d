rtl/pkg/msk_pkg.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_csa_multiply.sv
rtl/common/msk_select_add.sv
rtl/alloc/msk_alloc_pricer.sv
rtl/est/msk_est_fsum.sv
dv/unit/cap/msk_pred_price_tb.sv
