// Cover points of the top-level testbench
dv/top/msk_tb_cover.sv
dv/top/msk_tb_cover_alloc.sv
dv/top/msk_tb_cover_droop.sv
dv/top/msk_tb_cover_idle.sv
dv/top/msk_tb_cover_seq.sv
dv/top/msk_tb_cover_ramp.sv
