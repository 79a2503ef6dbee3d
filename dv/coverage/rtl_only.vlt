// Coverage of the RTL only

// The report judges the line and branch points of rtl/, so the testbenches
// and the bound checkers are left uninstrumented. Cover properties are user
// points and still count.
`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/checkers/*"
