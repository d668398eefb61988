// Checks for the register file
module oxl_regs_chk
  import oxl_pkg::*;
#(
    parameter int unsigned COUNTERS = 17
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic    [APB_ADDR_W-1:0] paddr,
    input logic    [          15:0] pwdata,
    input logic    [           1:0] pstrb,
    input logic                     pready,
    input logic                     pslverr,
    input logic    [APB_DATA_W-1:0] prdata,
    input logic                     irq,
    input logic    [     IRQ_W-1:0] int_status,
    input logic    [     IRQ_W-1:0] int_enable,
    input logic                     commit_req,
    input logic                     quiet,
    input logic    [           7:0] raaimt,
    input logic    [          19:0] post_level,
    input timing_t                  tim,
    input timing_t                  shadow,
    input cfg_t                     cfg,
    input logic    [           3:0] postpone,
    input logic    [           4:0] owed_r0,
    input logic    [           4:0] owed_r1,
    input logic                     recovery,
    input logic    [     RANKS-1:0] ref_mode,
    input logic                     cnt_clear,
    input logic    [COUNTERS-1:0][15:0] counters
);

  localparam logic [APB_ADDR_W-1:0] OFFSET_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_REF_CFG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFFSET_HIT_LIMIT = 12'h04C;
  localparam int unsigned CHECK_WAITS = 16;

  // APB response. Writes to the four checked registers take exactly CHECK_WAITS wait states,
  // and every other access takes none.
  logic        access;
  logic        access_write;
  logic        checked_write;
  int unsigned waits_q;
  logic        commit_seen_q;
  logic        commit_seen;

  assign access = psel && penable;
  assign access_write = access && pwrite;
  assign checked_write = access_write && (paddr == OFFSET_CTRL || paddr == OFFSET_COMMIT ||
                                          paddr == OFFSET_REF_CFG || paddr == OFFSET_HIT_LIMIT);
  assign commit_seen = commit_seen_q || commit_req;

  always_ff @(posedge clk) begin
    if (!rst_n || !access || pready) begin
      waits_q       <= 0;
      commit_seen_q <= 1'b0;
    end else begin
      waits_q       <= waits_q + 1;
      commit_seen_q <= commit_seen;
    end
  end

  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_pready_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !checked_write |-> pready);

  a_pready_check_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_write |-> pready == (waits_q == CHECK_WAITS))
  else $error("checked write at 0x%03h: PREADY %0d after %0d wait states", paddr, pready, waits_q);

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> (prdata == '0));

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  // Commit handshake
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_req && !quiet) |=> commit_req);

  a_commit_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_req && quiet) |=> !commit_req);

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // The bound formulas read only some fields of a timing set
  /* verilator lint_off UNUSEDSIGNAL */

  // T_commit of a timing set, in cycles
  function automatic int unsigned commit_cycles(input timing_t t);
    int unsigned close_nck;
    int unsigned maint_nck;
    int unsigned payment_nck;
    close_nck   = max2(32'(t.ras), 32'(t.cwl) + 4 + 32'(t.wr)) + 32'(t.rp);
    maint_nck   = max2(max2(32'(t.rfc), 32'(t.rfcsb)), max2(32'(t.rfm), 32'(t.drfm)));
    payment_nck = max2(32'(t.rfc), 4 * 32'(t.rfcsb));
    return 83 + (close_nck + 2 * maint_nck + 2 * payment_nck + 3) / 4;
  endfunction

  // Close of every blocked bank of a rank plus one refresh, in nCK
  function automatic int unsigned postpone_need(input timing_t t, input int unsigned maint_hit,
                                                input logic same_bank, input logic all_bank);
    int unsigned pair_nck;
    int unsigned other_nck;
    int unsigned step_nck;
    int unsigned close_nck;
    int unsigned spread_nck;
    spread_nck = (t.cl > t.cwl) ? 32'(t.cl) - 32'(t.cwl) : 32'(t.cwl) - 32'(t.cl);
    pair_nck = max2(32'(t.ccd_l), 32'(t.rtw)) + max2(32'(t.ccd_l), 32'(t.cwl) + 4 + 32'(t.wtr_l));
    other_nck = max2(32'(t.rtw), 4 + 32'(t.rank_turn) + spread_nck);
    step_nck = pair_nck + 2 * (other_nck + 4);
    close_nck = max2(32'(t.ras), 32'(t.rcd) + 16 * (maint_hit + 1) * step_nck +
                     max2(32'(t.rtp), 32'(t.cwl) + 4 + 32'(t.wr))) + 32'(t.rp) + 256;
    return close_nck + max2(same_bank ? 4 * 32'(t.rfcsb) : 0, all_bank ? 32'(t.rfc) : 0);
  endfunction

  // Both limits, which hold trivially with refresh off
  function automatic logic limits_met(input timing_t t, input int unsigned postpone_value,
                                      input int unsigned maint_hit, input logic same_bank,
                                      input logic ref_enable);
    logic mode_same = same_bank || (|ref_mode);
    logic mode_all = !same_bank || !(&ref_mode);
    return !ref_enable || (4 * commit_cycles(t) < 32'(t.refi) &&
                           max2(postpone_value, 1) * 32'(t.refi) >
                           postpone_need(t, maint_hit, mode_same, mode_all));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit bound T_commit of the interface specification, armed only when
  // no recovery refreshes are owed and the bound is shorter than tREFI
  int unsigned commit_bound;
  int unsigned commit_limit_q;
  int unsigned commit_cycles_q;
  logic        commit_armed_q;
  logic        commit_req_q;

  assign commit_bound = commit_cycles(tim);

  // A commit written during recovery is counted from the end of recovery
  logic commit_waits;
  logic commit_waits_q;

  assign commit_waits = recovery || 32'(owed_r0) > 32'(postpone) + 1 ||
      32'(owed_r1) > 32'(postpone) + 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_req_q    <= 1'b0;
      commit_waits_q  <= 1'b0;
      commit_armed_q  <= 1'b0;
      commit_limit_q  <= 0;
      commit_cycles_q <= 0;
    end else begin
      commit_req_q   <= commit_req;
      commit_waits_q <= commit_waits;
      if (commit_req && (!commit_req_q || commit_waits_q)) begin
        commit_armed_q  <= !commit_waits && 4 * commit_bound < 32'(tim.refi);
        commit_limit_q  <= commit_bound;
        commit_cycles_q <= 1;
      end else if (commit_req) begin
        commit_cycles_q <= commit_cycles_q + 1;
      end
    end
  end

  // The APB write is one cycle ahead of the request
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && commit_armed_q |-> commit_cycles_q + 1 <= commit_limit_q)
  else
    $error("COMMIT still pending after %0d cycles, bound %0d", commit_cycles_q + 1, commit_limit_q);

  // A commit that starts under a set outside the commit limit has no bound. With refresh off
  // any set may be active.
  a_commit_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && !commit_req_q && cfg.ref_enable |-> 4 * commit_bound < 32'(tim.refi))
  else
    $error(
        "COMMIT written under a set outside the commit limit: 4 x T_commit %0d nCK, tREFI %0d nCK",
        4 * commit_bound,
        tim.refi
    );

  // Programming limits, checked on the set that each swap makes active, with the live
  // POSTPONE, MAINT_HIT and refresh mode, while refresh is on
  int unsigned commit_limit_new;
  int unsigned postpone_need_new;

  assign commit_limit_new  = commit_cycles(shadow);
  assign postpone_need_new = postpone_need(shadow, 32'(cfg.maint_hit_limit),
                                           cfg.ref_same_bank || (|ref_mode),
                                           !cfg.ref_same_bank || !(&ref_mode));

  a_limit_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && quiet && cfg.ref_enable |-> 4 * commit_limit_new < 32'(shadow.refi))
  else
    $error(
        "committed set outside the commit limit: 4 x T_commit %0d nCK, tREFI %0d nCK",
        4 * commit_limit_new,
        shadow.refi
    );

  a_limit_postpone :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && quiet && cfg.ref_enable |->
          32'(postpone == 4'd0 ? 4'd1 : postpone) * 32'(shadow.refi) > postpone_need_new)
  else
    $error(
        "committed set outside the postponement limit: POSTPONE %0d x tREFI %0d nCK, close and refresh %0d nCK",
        postpone,
        shadow.refi,
        postpone_need_new
    );

  // Writes that a pending commit refuses
  logic                                    locked_addr;
  logic [$bits(cfg_t)+$bits(timing_t)-1:0] written;

  assign written = {cfg, shadow};

  assign locked_addr = paddr == OFFSET_REF_CFG || paddr == OFFSET_HIT_LIMIT ||
      (paddr >= 12'h100 && paddr <= 12'h12C && paddr[1:0] == 2'b00) ||
      (paddr == OFFSET_CTRL && pstrb[0] &&
       (pwdata[0] != cfg.ref_enable || pwdata[1] != cfg.ref_same_bank ||
        pwdata[2] != cfg.rfm_enable));

  a_refused_pslverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && pready && commit_seen && locked_addr |-> pslverr);

  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && pready && pslverr |=> $stable(written));

  c_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write && pready && commit_seen && locked_addr);

  // Limit check of each checked write, computed here from the values the write would put in
  // force. The set that each write is judged on is the shadow set for COMMIT and the active
  // set for the others.
  logic [3:0] written_postpone;
  logic [7:0] written_maint_hit;
  logic       written_same_bank;
  logic       written_ref_enable;
  logic       commit_write;
  logic       direct_write;
  logic       write_in_limit;

  logic unused_data;
  assign unused_data = ^pwdata[7:4];

  assign written_postpone = (paddr == OFFSET_REF_CFG && pstrb[0]) ? pwdata[3:0] : cfg.ref_postpone;
  assign written_maint_hit = (paddr == OFFSET_HIT_LIMIT && pstrb[1]) ? pwdata[15:8] :
      cfg.maint_hit_limit;
  assign written_same_bank = (paddr == OFFSET_CTRL && pstrb[0]) ? pwdata[1] : cfg.ref_same_bank;
  assign written_ref_enable = (paddr == OFFSET_CTRL && pstrb[0]) ? pwdata[0] : cfg.ref_enable;

  assign commit_write = access_write && pready && paddr == OFFSET_COMMIT && pstrb[0] && pwdata[0]
      && !commit_req;
  assign direct_write = access_write && pready && checked_write && paddr != OFFSET_COMMIT;
  assign write_in_limit = limits_met(commit_write ? shadow : tim, 32'(written_postpone),
                                     32'(written_maint_hit), written_same_bank,
                                     written_ref_enable);

  a_commit_judged :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> pslverr == !write_in_limit)
  else $error("COMMIT of a set %s the programming limits got PSLVERR %0d",
              write_in_limit ? "inside" : "outside", pslverr);

  a_commit_refused_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write && pslverr |=> !commit_req);

  a_direct_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_write && !(commit_seen && locked_addr) |-> pslverr == !write_in_limit)
  else $error("write at 0x%03h %s the programming limits got PSLVERR %0d", paddr,
              write_in_limit ? "inside" : "outside", pslverr);

  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && !write_in_limit);

  c_direct_refused :
  cover property (@(posedge clk) disable iff (!rst_n) direct_write && !write_in_limit);

  // Counter clear
  //
  // A clear loads only the steps of its own cycle, so the next value is at most one cycle's
  // events. The event-drop count takes two and three queue pushes and DROP_COUNT five record
  // sources. Between clears a counter never falls, because it saturates.
  localparam int unsigned INDEX_AXI_ERR = 2;
  localparam int unsigned INDEX_PHY_ERR = 3;
  localparam int unsigned INDEX_EVENT_DROP = 14;
  localparam int unsigned INDEX_DROP_COUNT = 16;

  function automatic int unsigned step_limit(input int unsigned index);
    case (index)
      INDEX_AXI_ERR, INDEX_PHY_ERR:       return 2;
      INDEX_EVENT_DROP, INDEX_DROP_COUNT: return 5;
      default:                            return 1;
    endcase
  endfunction

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnt_clear |=> 32'(counters[i]) <= step_limit(i))
    else $error("counter %0d reads %0d after CNT_CLEAR", i, counters[i]);

    a_counter_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cnt_clear |=> counters[i] >= $past(counters[i]))
    else $error("counter %0d fell from %0d to %0d", i, $past(counters[i]), counters[i]);
  end

  // Settings that writes may never reach
  a_raaimt_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) raaimt != '0);

  a_post_level_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) post_level != '0);

endmodule

// The owed counts are taken from the refresh unit, because STATUS reads 15 for 15 or more
bind oxl_regs oxl_regs_chk u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata[15:0]),
    .pstrb           (pstrb[1:0]),
    .pready          (pready),
    .pslverr         (pslverr),
    .prdata          (prdata),
    .irq             (irq),
    .int_status      (int_status_q),
    .int_enable      (int_enable_q),
    .commit_req      (commit_req_q),
    .quiet           (regs.quiet),
    .raaimt          (cfg_q.raaimt),
    .post_level      (cfg_q.post_level),
    .tim             (active_q),
    .shadow          (shadow_q),
    .cfg             (cfg_q),
    .postpone        (cfg_q.ref_postpone),
    .owed_r0         (oxl_top.u_refresh.owed_q[0]),
    .owed_r1         (oxl_top.u_refresh.owed_q[RANKS-1]),
    .recovery        (regs.sched_st.recovery),
    .ref_mode        (regs.ref_mode),
    .cnt_clear       (pulse_q.cnt_clear),
    .counters        ({
      regs.scrub_st.rec_drop_count,
      regs.host_st.bubble_count,
      regs.host_st.evq_drop_count,
      regs.host_st.post_reset_count,
      regs.refresh_st.frt_sat_count,
      regs.sched_st.bl_count,
      regs.sched_st.drain_count,
      regs.refresh_st.drfm_count,
      regs.refresh_st.rfm_count,
      regs.refresh_st.refsb_count,
      regs.refresh_st.refab_count,
      regs.scrub_st.scrub_write_count,
      regs.scrub_st.demand_drop_count,
      regs.scrub_st.phy_err_count,
      regs.scrub_st.axi_err_count,
      regs.scrub_st.uncorr_count,
      regs.scrub_st.corrected_count
    })
);
