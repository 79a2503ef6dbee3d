[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang msk_pkg.sv msk_alloc_railsum.sv msk_alloc_guard.sv msk_alloc_budget_formal.sv --top msk_alloc_budget_formal --no-implicit-memories
prep -top msk_alloc_budget_formal

[files]
../../rtl/pkg/msk_pkg.sv
../../rtl/alloc/msk_alloc_railsum.sv
../../rtl/alloc/msk_alloc_guard.sv
msk_alloc_budget_formal.sv
