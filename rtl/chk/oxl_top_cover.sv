// Test-plan cover points, on the signals between units
module oxl_top_cover
  import oxl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input maint_t       [RANKS-1:0] maint_req,
    // Only the fields a cover point names are read
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t       [SLOTS-1:0] slot,
    input logic                     drain_mode,
    input logic                     seed_a_zero,
    input logic                     seed_b_zero,
    input logic         [RANKS-1:0] mark_valid,
    input logic                     rep_valid,
    input line_report_t             rep
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Refresh urgent during a drain
  logic refresh_urgent;

  always_comb begin
    refresh_urgent = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (maint_req[r].level == MAINT_URGENT &&
          (maint_req[r].cmd == CMD_REFAB || maint_req[r].cmd == CMD_REFSB))
        refresh_urgent = 1'b1;
    end
  end

  // Column command to a bank whose DRFM is shown
  logic cas_behind_drfm;

  always_comb begin
    cas_behind_drfm = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (maint_req[r].level != MAINT_IDLE && maint_req[r].cmd == CMD_DRFM &&
          slot[1].valid && (slot[1].cmd == CMD_RD || slot[1].cmd == CMD_WR) &&
          slot[1].rank == RANK_W'(r) && slot[1].bank == maint_req[r].bank)
        cas_behind_drfm = 1'b1;
    end
  end

  // A line decoded before its rank's device was marked reaches scrub after it
  c_mark_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    rep_valid && !rep.marked && mark_valid[rep.rank]);

  c_refresh_urgent_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain_mode && refresh_urgent);

  c_scrub_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
    rep_valid && rep.src == SRC_SCRUB && rep.status == LS_POISONED);

  // Hits that the MAINT_HIT limit lets through ahead of the DRFM
  c_drfm_queued_hits :
  cover property (@(posedge clk) disable iff (!rst_n) cas_behind_drfm);

  c_sampler_seed_zero :
  cover property (@(posedge clk) disable iff (!rst_n) seed_a_zero || seed_b_zero);

endmodule

bind oxl_top oxl_top_cover u_top_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .maint_req  (maint_if.req),
    .slot       (issue_if.slot),
    .drain_mode (cfg_if.sched_st.drain_mode),
    .seed_a_zero(cfg_if.refresh_st.seed_a_zero),
    .seed_b_zero(cfg_if.refresh_st.seed_b_zero),
    .mark_valid (cfg_if.scrub_st.mark_valid),
    .rep_valid  (scrub_if.rep_valid),
    .rep        (scrub_if.rep)
);
