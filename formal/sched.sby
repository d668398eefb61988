# Scheduler progress and bookkeeping at one rank of two banks
[tasks]
bmc
bound
cover

[options]
bmc: mode bmc
bmc: depth 17
bound: mode bmc
bound: depth 58
cover: mode cover
cover: depth 40

[engines]
bmc: smtbmc yices
bound: abc bmc3
cover: smtbmc yices

[script]
bound: read_slang -G MAX_OUTSTANDING=4 -G MAX_READS=2 -G MAX_WRITES=2 -G NARROW=1 -G BOUND_ONLY=1 -G READ_PER_BANK=1 --top oxl_sched_fv oxl_pkg.sv oxl_sched_pkg.sv oxl_desc_if.sv oxl_wq_if.sv oxl_maint_if.sv oxl_bank_if.sv oxl_cand_if.sv oxl_issue_if.sv oxl_cfg_if.sv oxl_sched_queue.sv oxl_sched_cand.sv oxl_sched_arb.sv oxl_sched_bl.sv oxl_sched.sv oxl_sched_fv.sv
bmc: read_slang --top oxl_sched_fv oxl_pkg.sv oxl_sched_pkg.sv oxl_desc_if.sv oxl_wq_if.sv oxl_maint_if.sv oxl_bank_if.sv oxl_cand_if.sv oxl_issue_if.sv oxl_cfg_if.sv oxl_sched_queue.sv oxl_sched_cand.sv oxl_sched_arb.sv oxl_sched_bl.sv oxl_sched.sv oxl_sched_fv.sv
cover: read_slang --top oxl_sched_fv oxl_pkg.sv oxl_sched_pkg.sv oxl_desc_if.sv oxl_wq_if.sv oxl_maint_if.sv oxl_bank_if.sv oxl_cand_if.sv oxl_issue_if.sv oxl_cfg_if.sv oxl_sched_queue.sv oxl_sched_cand.sv oxl_sched_arb.sv oxl_sched_bl.sv oxl_sched.sv oxl_sched_fv.sv
prep -top oxl_sched_fv
setundef -init -zero
opt -full
opt_dff
opt -full
opt_clean
stat

[files]
../rtl/oxl_pkg.sv
../rtl/oxl_sched_pkg.sv
../rtl/oxl_desc_if.sv
../rtl/oxl_wq_if.sv
../rtl/oxl_maint_if.sv
../rtl/oxl_bank_if.sv
../rtl/oxl_cand_if.sv
../rtl/oxl_issue_if.sv
../rtl/oxl_cfg_if.sv
../rtl/oxl_sched_queue.sv
../rtl/oxl_sched_cand.sv
../rtl/oxl_sched_arb.sv
../rtl/oxl_sched_bl.sv
../rtl/oxl_sched.sv
oxl_sched_fv.sv
