`verilator_config
// Coverage exclusions. Every coverage_off line must end in a // reason.

// Scope: the figures are of the shipped RTL only
coverage_off -file "dv/*" // testbench, DRAM model and tests, not shipped
coverage_off -file "rtl/chk/*" // bound checkers, assertion-only code that is not shipped

// RTL code that never runs in simulation
coverage_off -file "rtl/oxl_ecc_pkg.sv" -lines 27-37 // gf_product, called only from the erasure table functions at elaboration
coverage_off -file "rtl/oxl_ecc_pkg.sv" -lines 90-173 // erasure table functions, evaluated at elaboration for the lane's localparams
coverage_off -file "rtl/oxl_regs.sv" -lines 183 // default arm of the timing read decode, whose index timing_index_ok has range-checked
coverage_off -file "rtl/oxl_regs.sv" -lines 235 // default arm of the timing write decode, whose index timing_index_ok has range-checked
coverage_off -file "rtl/oxl_refresh.sv" -lines 459 // rank 1 status arm under a RANKS_P > 1 test, which is constant at the two ranks built
