`verilator_config

// Lint waivers, one reason each

// The package holds the constants of every unit, and a build or a unit on its own reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msk_pkg.sv"

// These interface members have their consumers in units that are not built yet (telemetry, idle states, other policies).
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_idle_if.sv" -match "*'state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_idle_if.sv" -match "*'waking'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_temp_if.sv" -match "*'ext_hot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_temp_if.sv" -match "*'critical'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_status_if.sv" -match "*'targets_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'loop_started'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'policy'*"
