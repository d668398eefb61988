// Checks for the register file
module oxl_regs_chk
  import oxl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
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
    input logic    [           3:0] postpone,
    input logic    [           3:0] owed_r0,
    input logic    [           3:0] owed_r1,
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

  // Commit bound T_commit of the interface specification, armed only when
  // no recovery refreshes are owed and the bound is shorter than tREFI
  int unsigned commit_bound;
  int unsigned commit_limit_q;
  int unsigned commit_cycles_q;
  logic        commit_armed_q;
  logic        commit_req_q;

  always_comb begin
    int unsigned close_nck;
    int unsigned maint_nck;
    int unsigned payment_nck;
    close_nck = ((32'(tim.ras) > 32'(tim.cwl) + 4 + 32'(tim.wr)) ? 32'(tim.ras) :
                 32'(tim.cwl) + 4 + 32'(tim.wr)) + 32'(tim.rp);
    maint_nck = 32'(tim.rfc);
    if (32'(tim.rfcsb) > maint_nck) maint_nck = 32'(tim.rfcsb);
    if (32'(tim.rfm) > maint_nck) maint_nck = 32'(tim.rfm);
    if (32'(tim.drfm) > maint_nck) maint_nck = 32'(tim.drfm);
    payment_nck  = (32'(tim.rfc) > 4 * 32'(tim.rfcsb)) ? 32'(tim.rfc) : 4 * 32'(tim.rfcsb);
    commit_bound = 80 + (close_nck + 2 * maint_nck + 2 * payment_nck + 3) / 4;
  end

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

  // Timing fields the bound does not read
  logic unused_tim;
  assign unused_tim = ^{tim.cl, tim.rcd, tim.rc, tim.rrd_s, tim.rrd_l, tim.ccd_s, tim.ccd_l,
                        tim.faw, tim.wtr_s, tim.wtr_l, tim.rtp, tim.rtw, tim.rank_turn};

  // The APB write is one cycle ahead of the request
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req && commit_armed_q |-> commit_cycles_q + 1 <= commit_limit_q)
  else
    $error("COMMIT still pending after %0d cycles, bound %0d", commit_cycles_q + 1, commit_limit_q);

  // Settings that writes may never reach
  a_raaimt_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) raaimt != '0);

  a_post_level_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) post_level != '0);

endmodule

bind oxl_regs oxl_regs_chk u_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pready    (pready),
    .pslverr   (pslverr),
    .prdata    (prdata),
    .irq       (irq),
    .int_status(int_status_q),
    .int_enable(int_enable_q),
    .commit_req(commit_req_q),
    .quiet     (regs.quiet),
    .raaimt    (cfg_q.raaimt),
    .post_level(cfg_q.post_level),
    .tim       (active_q),
    .postpone  (cfg_q.ref_postpone),
    .owed_r0   (regs.refresh_st.owed_r0),
    .owed_r1   (regs.refresh_st.owed_r1),
    .recovery  (regs.sched_st.recovery)
);
