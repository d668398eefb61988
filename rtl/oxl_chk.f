rtl/chk/oxl_ecc_chk.sv
rtl/chk/oxl_host_chk.sv
rtl/chk/oxl_map_chk.sv
rtl/chk/oxl_ram_1r1w_chk.sv
rtl/chk/oxl_refresh_chk.sv
rtl/chk/oxl_refresh_hammer_chk.sv
rtl/chk/oxl_refresh_raa_chk.sv
rtl/chk/oxl_refresh_sampler_chk.sv
rtl/chk/oxl_regs_chk.sv
rtl/chk/oxl_sched_arb_chk.sv
rtl/chk/oxl_sched_chk.sv
rtl/chk/oxl_sched_queue_chk.sv
rtl/chk/oxl_scrub_chk.sv
rtl/chk/oxl_timing_chk.sv
rtl/chk/oxl_top_cover.sv
