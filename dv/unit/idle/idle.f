rtl/pkg/msk_pkg.sv
rtl/idle/msk_idle_core.sv
dv/unit/idle/msk_idle_core_tb.sv
