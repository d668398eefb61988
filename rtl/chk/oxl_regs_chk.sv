// Checks for the register file
module oxl_regs_chk
  import oxl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic    [APB_ADDR_W-1:0] paddr,
    input logic                     pwdata_same_bank,
    input logic                     pstrb_byte0,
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
    input logic                     recovery
);

  // APB response
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_pready_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> pready);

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
    return 80 + (close_nck + 2 * maint_nck + 2 * payment_nck + 3) / 4;
  endfunction

  // Close of a blocked bank plus one refresh, in nCK
  function automatic int unsigned postpone_need(input timing_t t, input int unsigned maint_hit,
                                                input logic same_bank);
    int unsigned turn_nck;
    int unsigned close_nck;
    turn_nck = max2(max2(32'(t.ccd_l), 32'(t.rtw)), 32'(t.cwl) + 4 + 32'(t.wtr_l));
    close_nck = max2(32'(t.ras), 32'(t.rcd) + maint_hit * turn_nck +
                     max2(32'(t.rtp), 32'(t.cwl) + 4 + 32'(t.wr))) + 32'(t.rp);
    return close_nck + (same_bank ? 4 * 32'(t.rfcsb) : 32'(t.rfc));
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

  // A commit that starts under a set outside the commit limit has no bound
  a_commit_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && !commit_req_q |-> 4 * commit_bound < 32'(tim.refi))
  else
    $error(
        "COMMIT written under a set outside the commit limit: 4 x T_commit %0d nCK, tREFI %0d nCK",
        4 * commit_bound,
        tim.refi
    );

  // Programming limits, checked on the set that each swap makes active, with the live
  // POSTPONE, MAINT_HIT and refresh mode. Writes of those registers outside a commit are not
  // checked. The commit limit only warns here, because the hammer tests commit a tREFI far
  // below it to reach a row period in simulation time, and they never commit under it.
  int unsigned commit_limit_new;
  int unsigned postpone_need_new;

  assign commit_limit_new  = commit_cycles(shadow);
  assign postpone_need_new = postpone_need(shadow, 32'(cfg.maint_hit_limit), cfg.ref_same_bank);

  a_limit_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && quiet |-> 4 * commit_limit_new < 32'(shadow.refi))
  else
    $warning(
        "committed set outside the commit limit: 4 x T_commit %0d nCK, tREFI %0d nCK",
        4 * commit_limit_new,
        shadow.refi
    );

  a_limit_postpone :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && quiet |->
          32'(postpone == 4'd0 ? 4'd1 : postpone) * 32'(shadow.refi) > postpone_need_new)
  else
    $error(
        "committed set outside the postponement limit: POSTPONE %0d x tREFI %0d nCK, close and refresh %0d nCK",
        postpone,
        shadow.refi,
        postpone_need_new
    );

  // Writes that a pending commit refuses
  logic                                    access_write;
  logic                                    locked_addr;
  logic [$bits(cfg_t)+$bits(timing_t)-1:0] written;

  assign written = {cfg, shadow};

  assign access_write = psel && penable && pwrite;
  assign locked_addr = (paddr == 12'h030) ||
      (paddr >= 12'h100 && paddr <= 12'h12C && paddr[1:0] == 2'b00) ||
      (paddr == 12'h004 && pstrb_byte0 && pwdata_same_bank != cfg.ref_same_bank);

  a_refused_pslverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && commit_req && locked_addr |-> pslverr);

  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && commit_req && locked_addr |=> $stable(written));

  a_locked_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && !commit_req && locked_addr |-> !pslverr);

  c_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n) access_write && commit_req && locked_addr);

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
    .pwdata_same_bank(pwdata[1]),
    .pstrb_byte0     (pstrb[0]),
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
    .recovery        (regs.sched_st.recovery)
);
