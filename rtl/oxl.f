rtl/oxl_pkg.sv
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
