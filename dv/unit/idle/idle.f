rtl/pkg/msk_pkg.sv
rtl/idle/msk_idle_core.sv
rtl/checkers/msk_idle_core_chk.sv
dv/unit/idle/msk_idle_core_tb.sv
