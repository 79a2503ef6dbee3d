[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang msk_pkg.sv msk_cap_pi.sv msk_cap_pi_formal.sv --top msk_cap_pi_formal
prep -top msk_cap_pi_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/cap/msk_cap_pi.sv
msk_cap_pi_formal.sv
