[tasks]
positive proof floor_zero
positive_cover reach floor_zero
gap proof floor_gap
gap_cover reach floor_gap

[options]
proof: mode prove
proof: depth 12
reach: mode cover
positive_cover: depth 24
gap_cover: depth 46

[engines]
smtbmc bitwuzla

[script]
floor_zero: read_slang -G KI_MIN=1 -G ERROR_MIN=256 -G FLOOR=0 --top msk_cap_floor_formal msk_pkg.sv msk_cap_pi.sv msk_cap_floor_formal.sv
floor_gap: read_slang -G KI_MIN=32 -G ERROR_MIN=2048 -G FLOOR=767 --top msk_cap_floor_formal msk_pkg.sv msk_cap_pi.sv msk_cap_floor_formal.sv
prep -top msk_cap_floor_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/cap/msk_cap_pi.sv
msk_cap_floor_formal.sv
