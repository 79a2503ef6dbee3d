// Allocator share step testbench sources
rtl/pkg/msk_pkg.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_select_add.sv
rtl/common/msk_csa_multiply.sv
rtl/alloc/msk_alloc_water.sv
rtl/alloc/msk_alloc_share_demand.sv
rtl/alloc/msk_alloc_share.sv
dv/unit/alloc_share/msk_alloc_share_tb.sv
dv/unit/alloc_share/msk_alloc_share_tb_large.sv
dv/unit/alloc_share/msk_alloc_share_tb_small.sv
