// Mudskipper-PMU sources

// Package and interfaces
rtl/pkg/msk_pkg.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_droop_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_railstate_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_rampstat_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_telread_if.sv
rtl/if/msk_temp_if.sv

// Common wrappers
rtl/common/msk_sync2.sv
rtl/common/msk_csa_tree.sv
rtl/common/msk_select_add.sv
rtl/common/msk_csa_multiply.sv

// Units
rtl/regs/msk_regmap_pkg.sv
rtl/regs/msk_regs_apb.sv
rtl/regs/msk_regs_config.sv
rtl/regs/msk_regs_tables.sv
rtl/regs/msk_regs_status.sv
rtl/regs/msk_regs_obs_pipe.sv
rtl/regs/msk_regs_obs.sv
rtl/regs/msk_regs_units.sv
rtl/regs/msk_regs_obs_units.sv
rtl/regs/msk_regs_telread.sv
rtl/regs/msk_regblock.sv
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
rtl/therm/msk_thermal.sv
rtl/cap/msk_cap_period.sv
rtl/cap/msk_cap_pi.sv
rtl/cap/msk_capping_loop.sv
rtl/alloc/msk_alloc_pkg.sv
rtl/alloc/msk_alloc_pricer.sv
rtl/alloc/msk_alloc_railsum.sv
rtl/alloc/msk_alloc_guard.sv
rtl/alloc/msk_alloc_fill.sv
rtl/alloc/msk_alloc_inputs.sv
rtl/alloc/msk_alloc_newton.sv
rtl/alloc/msk_alloc_scan_unit.sv
rtl/alloc/msk_alloc_scan_tree.sv
rtl/alloc/msk_alloc_scan.sv
rtl/alloc/msk_alloc_water.sv
rtl/alloc/msk_alloc_share_demand.sv
rtl/alloc/msk_alloc_share.sv
rtl/alloc/msk_alloc_trim.sv
rtl/alloc/msk_alloc_round.sv
rtl/alloc/msk_alloc_demand_ceiling.sv
rtl/alloc/msk_alloc_flags.sv
rtl/alloc/msk_alloc_predictor.sv
rtl/alloc/msk_alloc_sequencer.sv
rtl/alloc/msk_alloc_lanes.sv
rtl/alloc/msk_alloc_output.sv
rtl/alloc/msk_budget_allocator.sv
rtl/seq/msk_seq_max_tree.sv
rtl/seq/msk_seq_handshake.sv
rtl/seq/msk_seq_clk_channel.sv
rtl/seq/msk_seq_vreg_channel.sv
rtl/seq/msk_seq_rail.sv
rtl/seq/msk_opp_sequencer.sv
rtl/rail/msk_rail_add.sv
rtl/rail/msk_rail_multiply.sv
rtl/rail/msk_rail_update.sv
rtl/rail/msk_rail_extrapolate.sv
rtl/rail/msk_rail_ceiling.sv
rtl/rail/msk_rail_model.sv
rtl/droop/msk_droop_core.sv
rtl/droop/msk_droop_response.sv
rtl/ramp/msk_ramp_count.sv
rtl/ramp/msk_ramp_requests.sv
rtl/ramp/msk_ramp_group_pick.sv
rtl/ramp/msk_ramp_bucket.sv
rtl/ramp/msk_ramp_slots.sv
rtl/ramp/msk_ramp_wait.sv
rtl/ramp/msk_ramp_rail.sv
rtl/ramp/msk_ramp_limiter.sv
rtl/idle/msk_idle_core.sv
rtl/idle/msk_idle_states.sv
rtl/telemetry/msk_tel_add.sv
rtl/telemetry/msk_tel_split_add.sv
rtl/telemetry/msk_tel_lane.sv
rtl/telemetry/msk_tel_energy.sv
rtl/telemetry/msk_tel_cycles.sv
rtl/telemetry/msk_tel_read.sv
rtl/telemetry/msk_telemetry.sv

// Checkers
rtl/checkers/msk_regblock_chk.sv
rtl/checkers/msk_power_estimator_chk.sv
rtl/checkers/msk_thermal_chk.sv
rtl/checkers/msk_capping_loop_chk.sv
rtl/checkers/msk_budget_allocator_chk.sv
rtl/checkers/msk_opp_sequencer_chk.sv
rtl/checkers/msk_cap_pi_chk.sv
rtl/checkers/msk_rail_model_chk.sv
rtl/checkers/msk_droop_response_chk.sv
rtl/checkers/msk_idle_states_chk.sv
rtl/checkers/msk_idle_core_chk.sv
rtl/checkers/msk_ramp_limiter_chk.sv
rtl/checkers/msk_telemetry_chk.sv

// Top
rtl/top/msk_pmu.sv
