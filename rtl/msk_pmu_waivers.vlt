`verilator_config

// Lint waivers, one reason each

// The package holds the constants of every unit, and a build or a unit on its own reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msk_pkg.sv"
