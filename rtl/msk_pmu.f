// Mudskipper-PMU sources

// Package and interfaces
rtl/pkg/msk_pkg.sv
rtl/if/msk_budget_if.sv
rtl/if/msk_cap_if.sv
rtl/if/msk_cfg_if.sv
rtl/if/msk_est_if.sv
rtl/if/msk_idle_if.sv
rtl/if/msk_opstate_if.sv
rtl/if/msk_railstate_if.sv
rtl/if/msk_ramp_if.sv
rtl/if/msk_status_if.sv
rtl/if/msk_target_if.sv
rtl/if/msk_temp_if.sv

// Common wrappers

// Units

// Checkers

// Top
rtl/top/msk_pmu.sv
