rtl/pkg/msk_pkg.sv
rtl/alloc/msk_alloc_pricer.sv
dv/unit/cap/msk_pred_price_tb.sv
