rtl/oxl_pkg.sv
rtl/oxl_gf_pkg.sv
rtl/oxl_ecc_pkg.sv
rtl/oxl_sched_pkg.sv
rtl/oxl_timing_pkg.sv
rtl/oxl_refresh_pkg.sv
rtl/oxl_req_if.sv
rtl/oxl_desc_if.sv
rtl/oxl_wq_if.sv
rtl/oxl_bank_if.sv
rtl/oxl_cand_if.sv
rtl/oxl_issue_if.sv
rtl/oxl_maint_if.sv
rtl/oxl_ecc_if.sv
rtl/oxl_scrub_if.sv
rtl/oxl_cfg_if.sv
rtl/oxl_ram_1r1w.sv
rtl/oxl_ecc.sv
rtl/oxl_ecc_check.sv
rtl/oxl_ecc_dec.sv
rtl/oxl_ecc_enc.sv
rtl/oxl_ecc_lane.sv
rtl/oxl_host.sv
rtl/oxl_host_ar.sv
rtl/oxl_host_aw.sv
rtl/oxl_host_axchk.sv
rtl/oxl_host_evq.sv
rtl/oxl_host_ret.sv
rtl/oxl_host_rob.sv
rtl/oxl_host_wq.sv
rtl/oxl_map.sv
rtl/oxl_refresh.sv
rtl/oxl_refresh_drfm.sv
rtl/oxl_refresh_frt.sv
rtl/oxl_refresh_raa.sv
rtl/oxl_refresh_sampler.sv
rtl/oxl_regs_limit.sv
rtl/oxl_regs.sv
rtl/oxl_sched.sv
rtl/oxl_sched_arb.sv
rtl/oxl_sched_bl.sv
rtl/oxl_sched_cand.sv
rtl/oxl_sched_queue.sv
rtl/oxl_scrub.sv
rtl/oxl_scrub_bucket.sv
rtl/oxl_scrub_rec.sv
rtl/oxl_timing.sv
rtl/oxl_timing_bank.sv
rtl/oxl_timing_cnt.sv
rtl/oxl_timing_issue.sv
rtl/oxl_top.sv
