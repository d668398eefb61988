`verilator_config
// Coverage exclusions. Every coverage_off line must end in a // reason.

// Scope: the figures are of the shipped RTL only
coverage_off -file "dv/*" // testbench, DRAM model and tests, not shipped
coverage_off -file "rtl/chk/*" // bound checkers, assertion-only code that is not shipped
