`verilator_config
// Coverage exclusions. Every coverage_off line ends in its reason. An entry
// with -lines is followed by the text of its first and last source lines
// ("//   N: text"), which check_exclusions.py compares with the source.

// Scope: the figures are of the shipped RTL only
coverage_off -file "dv/*" // testbench, DRAM model and tests, not shipped
coverage_off -file "rtl/chk/*" // bound checkers, assertion-only code that is not shipped

// RTL code that never runs in simulation
coverage_off -file "rtl/oxl_ecc_pkg.sv" -lines 27-37 // gf_product, called only from the erasure table functions at elaboration
//   27: function automatic sym_t gf_product(input sym_t a, input sym_t b);
//   37: endfunction
coverage_off -file "rtl/oxl_ecc_pkg.sv" -lines 90-173 // erasure table functions, evaluated at elaboration for the lane's localparams
//   90: function automatic sym_t erase_locator(input int unsigned dev, input int unsigned half);
//   173: endfunction
coverage_off -file "rtl/oxl_regs.sv" -lines 187 // default arm of the timing read decode, whose callers pass only indices below TIMING_WORDS
//   187: default:  word = '0;
coverage_off -file "rtl/oxl_regs.sv" -lines 239 // default arm of the timing write decode, whose callers pass only indices below TIMING_WORDS
//   239: default: next = t;
coverage_off -file "rtl/oxl_refresh.sv" -lines 597 // RANKS_P > 1 is constant true at the two ranks built, so the untaken arm of this test never runs
//   597: if (RANKS_P > 1) cfg.refresh_st.owed_r1 = owed_status(owed_q[RANKS_P-1]);
