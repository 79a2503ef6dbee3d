`verilator_config

// Lint waivers, one reason each

// The package holds the constants of every unit, and a build or a unit on its own reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msk_pkg.sv"

// These interface members are published for units and policies to come and have no consumer in the present units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_status_if.sv" -match "*'targets_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'loop_started'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'policy'*"

// No unit reads the rail model's per-rail refresh strobe yet, and the register block reads the outputs it qualifies.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_railstate_if.sv" -match "*'valid'*"
