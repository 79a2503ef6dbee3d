// Demand scan unit testbench sources
rtl/pkg/msk_pkg.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_select_add.sv
rtl/common/msk_csa_multiply.sv
rtl/alloc/msk_alloc_newton.sv
rtl/alloc/msk_alloc_scan_tree.sv
rtl/alloc/msk_alloc_scan_unit.sv
rtl/alloc/msk_alloc_scan.sv
dv/unit/alloc_scan/msk_alloc_scan_tb.sv
dv/unit/alloc_scan/msk_alloc_scan_tb_large.sv
dv/unit/alloc_scan/msk_alloc_scan_tb_small.sv
