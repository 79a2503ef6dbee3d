// Allocator unit testbench sources
rtl/pkg/msk_pkg.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_temp_if.sv
rtl/alloc/msk_alloc_pkg.sv
rtl/alloc/msk_alloc_pricer.sv
rtl/alloc/msk_alloc_railsum.sv
rtl/alloc/msk_alloc_inputs.sv
rtl/alloc/msk_alloc_fill.sv
rtl/alloc/msk_alloc_round.sv
rtl/alloc/msk_alloc_newton.sv
rtl/alloc/msk_alloc_scan_unit.sv
rtl/alloc/msk_alloc_scan_tree.sv
rtl/alloc/msk_alloc_scan.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_select_add.sv
rtl/common/msk_csa_multiply.sv
rtl/alloc/msk_alloc_water.sv
rtl/alloc/msk_alloc_share_demand.sv
rtl/alloc/msk_alloc_share.sv
rtl/alloc/msk_alloc_trim.sv
rtl/alloc/msk_alloc_demand_ceiling.sv
rtl/alloc/msk_alloc_flags.sv
rtl/alloc/msk_alloc_predictor.sv
rtl/alloc/msk_alloc_guard.sv
rtl/alloc/msk_alloc_sequencer.sv
rtl/alloc/msk_alloc_lanes.sv
rtl/alloc/msk_alloc_output.sv
rtl/alloc/msk_budget_allocator.sv
rtl/checkers/msk_budget_allocator_chk.sv
dv/unit/alloc/msk_alloc_tb.sv
