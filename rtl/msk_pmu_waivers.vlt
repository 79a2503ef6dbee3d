`verilator_config

// Lint waivers, one reason each

// The package holds the constants of every unit, and a build or a unit on its own reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msk_pkg.sv"

// These interface members have their consumers in units that are not connected yet (telemetry, idle states) or not built (other policies).
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_temp_if.sv" -match "*'ext_hot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_temp_if.sv" -match "*'critical'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_status_if.sv" -match "*'targets_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'loop_started'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'policy'*"

// The rail model, droop response, ramp limiter, idle-state unit and telemetry read these members, and they are not yet connected in the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'rm_enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'rm_coef'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'rm_horizon'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'stretch_threshold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'stretch_release'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'throttle_threshold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'throttle_release'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'droop_persist'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'droop_release'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'ramp_concurrent'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'ramp_bucket'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'ramp_refill'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'ramp_time'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'ramp_step'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'idle_timeout'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'wake_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'idle_fault_clr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_cfg_if.sv" -match "*'tel_scale'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_ramp_if.sv" -match "*'full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_telread_if.sv" -match "*'word'*"

// No unit reads the rail model's per-rail refresh strobe yet, and the register block reads the outputs it qualifies.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msk_railstate_if.sv" -match "*'valid'*"
