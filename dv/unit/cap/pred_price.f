rtl/pkg/msk_pkg.sv
rtl/alloc/msk_alloc_pricer.sv
rtl/est/msk_est_fsum.sv
dv/unit/cap/msk_pred_price_tb.sv
