// Top-level testbench, small build
-f rtl/msk_pmu_small.f
+incdir+dv/top
dv/top/msk_tb_pkg.sv
dv/top/msk_tb_apb.sv
dv/top/msk_tb_vreg.sv
dv/top/msk_tb_clkgen.sv
dv/top/msk_tb_cores.sv
dv/top/msk_tb_plant.sv
dv/top/msk_tb_handshake_check.sv
dv/top/msk_tb_checks.sv
dv/top/msk_tb_rail_plant.sv
dv/top/msk_tb_droop_check.sv
dv/top/msk_tb_idle_dev.sv
dv/top/msk_tb_idle_check.sv
dv/top/msk_tb.sv
