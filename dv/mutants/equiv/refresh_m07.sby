# m07 against the unmutated refresh unit across reset
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang --top oxl_refresh_miter oxl_pkg.sv oxl_refresh_pkg.sv oxl_maint_if.sv oxl_issue_if.sv oxl_cfg_if.sv oxl_ram_1r1w.sv oxl_refresh_drfm.sv oxl_refresh_frt.sv oxl_refresh_raa.sv oxl_refresh_sampler.sv oxl_refresh.sv oxl_refresh_m07.sv oxl_refresh_miter.sv
prep -top oxl_refresh_miter

[files]
src/oxl_pkg.sv
src/oxl_refresh_pkg.sv
src/oxl_maint_if.sv
src/oxl_issue_if.sv
src/oxl_cfg_if.sv
src/oxl_ram_1r1w.sv
src/oxl_refresh_drfm.sv
src/oxl_refresh_frt.sv
src/oxl_refresh_raa.sv
src/oxl_refresh_sampler.sv
src/oxl_refresh.sv
src/oxl_refresh_m07.sv
src/oxl_refresh_miter.sv
