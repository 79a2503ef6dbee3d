rtl/pkg/msk_pkg.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_railstate_if.sv
rtl/if/msk_status_if.sv
rtl/rail/msk_rail_add.sv
rtl/common/msk_csa_tree.sv
rtl/rail/msk_rail_ceiling.sv
rtl/rail/msk_rail_extrapolate.sv
rtl/rail/msk_rail_multiply.sv
rtl/rail/msk_rail_update.sv
rtl/rail/msk_rail_model.sv
rtl/checkers/msk_rail_model_chk.sv
dv/unit/rail/tb_rail.sv
dv/unit/rail/tb_rail_large.sv
dv/unit/rail/tb_rail_small.sv
