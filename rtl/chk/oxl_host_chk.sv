// Checks for oxl_host
module oxl_host_chk
  import oxl_pkg::*;
#(
    parameter int unsigned ROB_DEPTH_P = ROB_DEPTH,
    parameter int unsigned WQ_DEPTH_P = WQ_DEPTH_P,
    parameter int unsigned AR_QUEUE_DEPTH_P = AR_QUEUE_DEPTH_P,
    localparam int unsigned ROB_PTR_W = $clog2(ROB_DEPTH_P),
    localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH_P),
    localparam int unsigned AR_COUNT_W = $clog2(AR_QUEUE_DEPTH_P + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,

    input logic                  rd_valid,
    input logic      [TAG_W-1:0] rd_tag,
    input req_kind_e             rd_kind,
    input logic                  wr_valid,
    input logic      [TAG_W-1:0] wr_tag,
    input req_kind_e             wr_kind,

    input logic [WQ_DEPTH_P-1:0] eligible,
    input logic [WQ_DEPTH_P-1:0] cancel,
    input logic                  drop_valid,
    input logic [  WQ_PTR_W-1:0] drop_slot,

    input logic                         wr_issue,
    input logic         [ WQ_PTR_W-1:0] wr_issue_slot,
    input logic                         enc_valid,
    input logic                         ret_valid,
    input logic                         stray,
    input logic                         dec_valid,
    input logic         [    TAG_W-1:0] dec_tag,
    input logic                         dec_bubble,
    input line_status_e                 dec_status,
    input logic         [ROB_DEPTH-1:0] dec_rob_sel,
    input logic         [ WQ_DEPTH-1:0] dec_merge_sel,
    input logic         [          6:0] ret_pending,
    input logic                         rd_issue,
    input logic                         col_valid,

    input logic pick_valid,
    input logic pick_ready,
    input logic pick_index_ok,

    input logic       bubble,
    input logic       bubble_req,
    input logic       bubble_out,
    input logic       copy_waiting,
    input logic       copy_done,
    input logic       copy_held,
    input logic [7:0] fwd_wait,
    input logic [7:0] wait_count,
    input logic [5:0] rd_latency,
    input logic       scrub_rep_valid,

    input logic [ WQ_DEPTH_P-1:0] slot_valid,
    input logic [ WQ_DEPTH_P-1:0] slot_issued,
    input logic [ WQ_DEPTH_P-1:0] slot_doomed,
    input logic [ WQ_DEPTH_P-1:0] merge_out,
    input logic [ WQ_DEPTH_P-1:0] live_hit,
    input logic [ WQ_DEPTH_P-1:0] s1_match,
    input logic                   pend_set,
    input logic [ WQ_DEPTH_P-1:0] pend_mask,
    input logic [ WQ_DEPTH_P-1:0] resolve,
    input logic [ WQ_DEPTH_P-1:0] resolve_err,
    input logic                   fwd_launch,
    input logic [   WQ_PTR_W-1:0] fwd_launch_slot,
    input logic [ WQ_DEPTH_P-1:0] src_ready,
    input logic [ WQ_DEPTH_P-1:0] slot_free,
    input logic [ROB_DEPTH_P-1:0] fwd_waiting,
    input logic [ROB_DEPTH_P-1:0] fwd_launching,
    input logic [   WQ_PTR_W-1:0] fwd_src        [ROB_DEPTH_P],
    input logic [ WQ_DEPTH_P-1:0] w_pending,
    input logic [            1:0] wbuf_count,
    input logic [   WQ_PTR_W-1:0] wbuf_head_slot,
    input logic [   WQ_PTR_W-1:0] wbuf_next_slot,
    input logic [            1:0] wbuf_valid,
    input logic [   WQ_PTR_W-1:0] wbuf_slot_0,
    input logic [   WQ_PTR_W-1:0] wbuf_slot_1,
    input logic                   fetch_read,
    input logic [   WQ_PTR_W-1:0] fetch_slot,
    input logic [            1:0] fetch_take,
    input logic                   ev0_dropped,
    input logic                   ev1_dropped,
    input logic                   evq_drop,
    input logic                   post_reset,

    input logic                                   arready,
    input logic                                   skid_valid,
    input logic [      REQ_W-1:0]                 skid_requester,
    input logic [ REQUESTERS-1:0][AR_COUNT_W-1:0] ar_queued,
    input logic [ REQUESTERS-1:0]                 ar_head_valid,
    input logic [            7:0]                 ar_used,
    input logic                                   split_take,
    input logic [LINE_ADDR_W-1:0]                 split_line,

    input logic                  aw_fire,
    input logic [  WQ_PTR_W-1:0] aw_ptr,
    input logic [  WQ_PTR_W-1:0] aw_w_ptr,
    input logic [  WQ_PTR_W-1:0] aw_b_ptr,
    input logic [    WQ_PTR_W:0] aw_count,
    input logic [WQ_DEPTH_P-1:0] aw_entry_valid,

    input logic                   w_request,
    input logic                   w_fire,
    input logic [LINE_ADDR_W-1:0] w_line,
    input logic [   WQ_PTR_W-1:0] w_slot,
    input logic [LINE_ADDR_W-1:0] slot_line [WQ_DEPTH_P],
    input logic [    ROB_PTR_W:0] fwd_count [WQ_DEPTH_P],
    input logic                   alloc,
    input logic [LINE_ADDR_W-1:0] alloc_line,
    input logic                   s1_mem,
    input logic [LINE_ADDR_W-1:0] s1_line,
    input logic [ WQ_DEPTH_P-1:0] eq_w,
    input logic                   s1_eq_w,

    input logic [TAG_W-1:0] ret_head_tag,
    input logic [TAG_W-1:0] ret_fifo_tag,
    input logic [      7:0] ret_head_due,
    input logic [      7:0] ret_fifo_due
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI response channels
  a_r_stable :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}));
  a_b_stable :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}));
  a_r_idle_zero :
  assert property (!rvalid |-> (rid == '0) && (rresp == '0) && !rlast);

  // Request ports
  a_rd_tag :
  assert property (rd_valid |->
      ((rd_kind == KIND_READ) && (rd_tag < MERGE_TAG_BASE)) ||
      ((rd_kind == KIND_MERGE) && (rd_tag >= MERGE_TAG_BASE) && (rd_tag < WQ_TAG_BASE)));
  a_wr_tag :
  assert property (wr_valid |-> (wr_kind == KIND_WRITE) && (wr_tag >= WQ_TAG_BASE));

  // Write address ring, one entry per write-queue slot
  a_aw_count_limit :
  assert property (aw_count <= (WQ_PTR_W + 1)'(WQ_DEPTH_P));
  a_aw_count_exact :
  assert property (int'(aw_count) == $countones(aw_entry_valid));
  a_aw_ptr_range :
  assert property ((int'(aw_ptr) < WQ_DEPTH_P) && (int'(aw_w_ptr) < WQ_DEPTH_P) &&
                   (int'(aw_b_ptr) < WQ_DEPTH_P));
  a_aw_into_free :
  assert property (aw_fire |-> !aw_entry_valid[aw_ptr]);

  // Write slots toward the scheduler
  a_eligible_cancel :
  assert property ((eligible & cancel) == '0);
  a_drop_cancelled :
  assert property (drop_valid |-> cancel[drop_slot]);
  a_wr_issue_live :
  assert property (wr_issue |->
      slot_valid[wr_issue_slot] && !slot_issued[wr_issue_slot] && !slot_doomed[wr_issue_slot]);

  // The fetch merges exactly the buffered beats of its slot, and no beat
  // outlives its slot
  a_fetch_takes_buffered :
  assert property (fetch_read |->
      (fetch_take[0] == (wbuf_valid[0] && (wbuf_slot_0 == fetch_slot))) &&
      (fetch_take[1] == (wbuf_valid[1] && (wbuf_slot_1 == fetch_slot))));
  a_buffered_slot_valid :
  assert property ((w_pending & ~slot_valid) == '0);

  // Write data pipeline, checked through reset as well. The history only
  // counts once it holds three broadcasts from after the start of
  // simulation, so its fill count starts from an initial value instead of a
  // reset, which this checker must see through.
  logic [2:0] wr_history;
  /* verilator lint_off PROCASSINIT */
  logic [1:0] history_fill = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    wr_history <= {wr_history[1:0], wr_issue};
    if (history_fill != 2'd3) history_fill <= history_fill + 1'b1;
  end

  a_enc_after_wr :
  assert property (disable iff (1'b0) wr_issue |-> ##3 enc_valid);
  a_enc_has_wr :
  assert property (disable iff (1'b0) (history_fill == 2'd3) |-> (enc_valid == wr_history[2]));

  for (genvar s = 0; s < WQ_DEPTH_P; s++) begin : g_slot
    a_cancel_held :
    assert property (cancel[s] && !(drop_valid && (drop_slot == WQ_PTR_W'(s))) |=> cancel[s]);
    // eligibility is never taken back before the WR
    a_eligible_kept :
    assert property (eligible[s] && !(wr_issue && (wr_issue_slot == WQ_PTR_W'(s))) |=> eligible[s]);
    // a slot marked for cancel or drop takes no new forwards
    a_doomed_no_forward :
    assert property (slot_doomed[s] |-> !s1_match[s]);
  end

  // One live slot per line
  a_one_hit :
  assert property ($onehot0(live_hit));
  a_one_forward :
  assert property ($onehot0(s1_match));

  // Merge bookkeeping
  a_merge_expected :
  assert property (dec_valid && (dec_tag >= MERGE_TAG_BASE) &&
                                     (dec_tag < WQ_TAG_BASE) |-> merge_out[dec_tag[WQ_PTR_W-1:0]]);
  a_dec_not_write_tag :
  assert property (dec_valid && !dec_bubble |-> dec_tag < WQ_TAG_BASE);
  a_dec_rob_sel :
  assert property (dec_rob_sel == ((dec_valid && !dec_bubble && (dec_tag < MERGE_TAG_BASE)) ?
                                   (ROB_DEPTH'(1) << dec_tag[ROB_IDX_W-1:0]) : '0));
  a_dec_merge_sel :
  assert property (dec_merge_sel == ((dec_valid && !dec_bubble && (dec_tag >= MERGE_TAG_BASE) &&
                                      (dec_tag < WQ_TAG_BASE)) ?
                                     (WQ_DEPTH'(1) << dec_tag[WQ_IDX_W-1:0]) : '0));
  a_pend_not_resolved :
  assert property (pend_set |-> $onehot(pend_mask) && ((pend_mask & resolve) == '0));
  a_err_resolves :
  assert property ((resolve_err & ~resolve) == '0);
  a_fwd_source_ready :
  assert property (fwd_launch |-> src_ready[fwd_launch_slot]);
  // a forward copy never reads a slot with a beat between compare and RAM
  a_fwd_no_beat_in_flight :
  assert property (fwd_launch |->
      !w_pending[fwd_launch_slot] && !(w_fire && (w_slot == fwd_launch_slot)));

  // Every reorder-buffer slot waiting to forward (RS_FWD) is counted by its
  // write slot, and that slot is neither cancelled nor freed under it. A
  // slot may be freed in the cycle its last copy reads the RAM.
  logic [ROB_PTR_W:0] fwd_readers[WQ_DEPTH_P];
  always_comb begin
    for (int s = 0; s < WQ_DEPTH_P; s++) begin
      fwd_readers[s] = '0;
      for (int t = 0; t < ROB_DEPTH_P; t++) begin
        if (fwd_waiting[t] && (fwd_src[t] == WQ_PTR_W'(s))) fwd_readers[s] = fwd_readers[s] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < WQ_DEPTH_P; s++) begin : g_count
    a_fwd_count_exact :
    assert property (fwd_count[s] == fwd_readers[s]);
  end

  for (genvar t = 0; t < ROB_DEPTH_P; t++) begin : g_reader
    a_fwd_source_kept :
    assert property (fwd_waiting[t] |->
        slot_valid[fwd_src[t]] && !cancel[fwd_src[t]] &&
        !(slot_free[fwd_src[t]] && !fwd_launching[t]));
  end

  // The registered in-flight bits name exactly the slots of the beats in the
  // beat buffer
  logic [WQ_DEPTH_P-1:0] buffered;
  always_comb begin
    buffered = '0;
    if (wbuf_count != 2'd0) buffered[wbuf_head_slot] = 1'b1;
    if (wbuf_count == 2'd2) buffered[wbuf_next_slot] = 1'b1;
  end
  a_inflight_exact :
  assert property (w_pending == buffered);

  // The W line compares are registered one cycle ahead and must equal the
  // compares of this cycle wherever a slot is in use
  logic [WQ_DEPTH_P-1:0] eq_now;
  always_comb begin
    for (int s = 0; s < WQ_DEPTH_P; s++) eq_now[s] = (slot_line[s] == w_line);
  end
  a_eq_registered :
  assert property ((eq_w & slot_valid) == (eq_now & slot_valid));
  a_split_eq_registered :
  assert property (s1_eq_w == (s1_mem && (s1_line == w_line)));

  // Tag-time ordering
  logic w_line_counted;
  always_comb begin
    w_line_counted = 1'b0;
    for (int s = 0; s < WQ_DEPTH_P; s++) begin
      if (slot_valid[s] && !slot_issued[s] && (slot_line[s] == w_line) && (fwd_count[s] != '0))
        w_line_counted = 1'b1;
    end
  end

  // the splitter sees a forward hold through a register
  a_no_tag_after_w_waits :
  assert property (w_request && (w_line_counted || (s1_mem && (s1_line == w_line))) |=>
      !(split_take && (split_line == $past(
      w_line
  ))));
  // a new write slot sees every tagged read, the one in the split stage by the hold
  a_alloc_after_split_stage :
  assert property (alloc |-> !(s1_mem && (s1_line == alloc_line)));

  // Read burst queues
  a_arready_skid :
  assert property (arready == !skid_valid);
  a_skid_waits_for_room :
  assert property (skid_valid && (ar_queued[skid_requester] == AR_COUNT_W'(AR_QUEUE_DEPTH_P)) |=>
      skid_valid && $stable(
      skid_requester
  ));
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    a_queue_limit :
    assert property (ar_queued[r] <= AR_COUNT_W'(AR_QUEUE_DEPTH_P));
    a_head_first :
    assert property ((ar_queued[r] != '0) |-> ar_head_valid[r]);
  end

  logic [7:0] queued_total;
  always_comb begin
    queued_total = 8'(skid_valid);
    for (int r = 0; r < REQUESTERS; r++) queued_total = queued_total + 8'(ar_queued[r]);
  end
  a_ar_used_total :
  assert property (ar_used == queued_total);

  // Read return
  a_ret_or_stray :
  assert property (!(ret_valid && stray));
  a_ret_head_registered :
  assert property ((ret_pending != '0) |->
      (ret_head_tag == ret_fifo_tag) && (ret_head_due == ret_fifo_due));
  a_ret_fifo_room :
  assert property (rd_issue |-> ret_pending < 7'd64);

  // A registered R pick stays ready (state RS_READY, 5) at its chain head
  // until it is taken
  a_pick_held :
  assert property (pick_valid |-> pick_ready && pick_index_ok);

  // Column bubble. The request is a level that falls in the cycle after its
  // broadcast, and no second bubble comes before the first has left the
  // decoder, so one request gets exactly one bubble.
  a_bubble_requested :
  assert property (bubble |-> $past(bubble_req));
  a_bubble_empty_slot :
  assert property (bubble |-> !col_valid);
  a_bubble_clears_request :
  assert property (bubble |=> !bubble_req);
  a_bubble_one_outstanding :
  assert property (bubble |-> !bubble_out);
  a_bubble_request_held :
  assert property (bubble_req && !bubble |=> bubble_req);
  a_bubble_asked_in_time :
  assert property (copy_waiting && !copy_done && !bubble_out && !bubble_req &&
                   (wait_count >= fwd_wait) |=> bubble_req);
  a_bubble_entry_clean :
  assert property (dec_valid && dec_bubble |-> (dec_status == LS_CLEAN));
  a_bubble_not_reported :
  assert property (dec_valid && dec_bubble |=> !scrub_rep_valid);
  a_bubble_entry_pops :
  assert property (dec_valid && dec_bubble |-> bubble_out);
  // a copy in flight or buffered takes the write port as the bubble leaves
  a_bubble_finishes_copy :
  assert property (dec_valid && dec_bubble && copy_held |-> copy_done);

  // A waiting copy finishes within the bound of the Ordering contract,
  // leaving out the cycles in which the request waits for its grant. A
  // bubble still out for an earlier copy can delay the request by up to one
  // read return, hence the larger of the two waits.
  //
  // The bubble is asked for in the first cycle in which the count has reached
  // the FWD_WAIT in force, so the wait is judged by the age at that cycle, and
  // by the live FWD_WAIT before it. The bound holds only while RD_LATENCY is
  // not changed, so a wait is not judged if it changes during the wait or in
  // the RETURN_SPAN cycles before, where an earlier bubble may still be out.
  localparam logic [6:0] RETURN_SPAN = 7'd72;

  logic [9:0] copy_age;
  logic [9:0] copy_first;
  logic [9:0] copy_limit;
  logic [9:0] copy_asked;
  logic [9:0] asked_age_q;
  logic       asked_q;
  logic [5:0] rd_latency_q;
  logic [6:0] latency_stable_for;
  logic       latency_moved_q;

  always_ff @(posedge clk) begin
    if (!rst_n || copy_done || !copy_waiting) copy_age <= '0;
    else if (!(bubble_req && !bubble) && (copy_age != '1)) copy_age <= copy_age + 1'b1;
  end

  assign copy_asked = asked_q ? asked_age_q : (copy_age > 10'(fwd_wait)) ? copy_age : 10'(fwd_wait);

  always_ff @(posedge clk) begin
    rd_latency_q <= rd_latency;
    if (!rst_n || rd_latency != rd_latency_q) latency_stable_for <= '0;
    else if (latency_stable_for != '1) latency_stable_for <= latency_stable_for + 7'd1;
    if (!rst_n || copy_done || !copy_waiting) begin
      asked_q         <= 1'b0;
      asked_age_q     <= '0;
      latency_moved_q <= !rst_n || latency_stable_for < RETURN_SPAN;
    end else begin
      if (!asked_q && copy_age >= 10'(fwd_wait)) begin
        asked_q     <= 1'b1;
        asked_age_q <= copy_asked;
      end
      if (rd_latency != rd_latency_q) latency_moved_q <= 1'b1;
    end
  end

  assign copy_first = (copy_asked > (10'(rd_latency) + 10'd9)) ? copy_asked :
                      (10'(rd_latency) + 10'd9);
  assign copy_limit = copy_first + 10'(rd_latency) + 10'd10;

  a_copy_bound :
  assert property (!latency_moved_q && rd_latency == rd_latency_q |-> copy_age <= copy_limit);

  // Error events
  a_axi_events_kept :
  assert property (!ev0_dropped);
  a_phy_drop_counted :
  assert property (ev1_dropped |=> evq_drop);
  a_drop_flag_has_drop :
  assert property (evq_drop |-> $past(ev0_dropped || ev1_dropped));
  a_post_reset_not_stray :
  assert property (!(post_reset && stray));

endmodule

bind oxl_host oxl_host_chk #(
    .ROB_DEPTH_P     (ROB_DEPTH_P),
    .WQ_DEPTH_P      (WQ_DEPTH_P),
    .AR_QUEUE_DEPTH_P(AR_QUEUE_DEPTH_P)
) u_host_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rvalid         (s_axi_rvalid),
    .rready         (s_axi_rready),
    .rid            (s_axi_rid),
    .rdata          (s_axi_rdata),
    .rresp          (s_axi_rresp),
    .rlast          (s_axi_rlast),
    .bvalid         (s_axi_bvalid),
    .bready         (s_axi_bready),
    .bid            (s_axi_bid),
    .bresp          (s_axi_bresp),
    .rd_valid       (req.rd_valid),
    .rd_tag         (req.rd.tag),
    .rd_kind        (req.rd.kind),
    .wr_valid       (req.wr_valid),
    .wr_tag         (req.wr.tag),
    .wr_kind        (req.wr.kind),
    .eligible       (wq_eligible),
    .cancel         (wq_cancel),
    .drop_valid     (wq.drop_valid),
    .drop_slot      (wq.drop_slot[WQ_PTR_W-1:0]),
    .wr_issue       (wr_issue),
    .wr_issue_slot  (col_cmd.tag[WQ_PTR_W-1:0]),
    .enc_valid      (ecc.enc_valid),
    .ret_valid      (ecc.ret_valid),
    .stray          (stray),
    .dec_valid      (ecc.dec_valid),
    .dec_tag        (ecc.dec.tag),
    .dec_bubble     (ecc.dec.bubble),
    .dec_status     (ecc.dec.status),
    .dec_rob_sel    (ecc.dec_rob_sel),
    .dec_merge_sel  (ecc.dec_merge_sel),
    .ret_pending    (ret_pending),
    .rd_issue       (rd_issue),
    .col_valid      (col_cmd.valid),
    .pick_valid     (u_rob.r_pick_valid),
    .pick_ready     ((3'(u_rob.state[u_rob.r_sel]) == 3'd5) && u_rob.head[u_rob.r_sel]),
    .pick_index_ok  (u_rob.r_pick == (ROB_DEPTH_P'(1) << u_rob.r_sel)),
    .bubble         (issue.bubble),
    .bubble_req     (issue.bubble_req),
    .bubble_out     (u_rob.bubble_out),
    .copy_waiting   (u_rob.copy_waiting),
    .copy_done      (u_rob.copy_done),
    .copy_held      (u_rob.fwd_inflight || (u_rob.fb_count != 2'd0)),
    .fwd_wait       (cfg.cfg.fwd_wait),
    .wait_count     (u_rob.wait_count),
    .rd_latency     (cfg.cfg.rd_latency),
    .scrub_rep_valid(scrub.rep_valid),
    .slot_valid     (u_wq.valid),
    .slot_issued    (u_wq.issued),
    .slot_doomed    (u_wq.doomed),
    .merge_out      (u_wq.merge_out),
    .live_hit       (u_wq.scrub_turn ? u_wq.hit_s : u_wq.hit_w),
    .s1_match       (u_wq.s1_match),
    .pend_set       (pend_set),
    .pend_mask      (pend_mask),
    .resolve        (resolve),
    .resolve_err    (resolve_err),
    .fwd_launch     (fwd_launch),
    .fwd_launch_slot(fwd_launch_slot),
    .src_ready      (src_ready),
    .slot_free      (u_wq.free_now),
    .fwd_waiting    (u_rob.fwd_waiting),
    .fwd_launching  ({ROB_DEPTH_P{fwd_launch}} & u_rob.fwd_first),
    .fwd_src        (u_rob.fwd_src),
    .w_pending      (u_wq.w_pending),
    .wbuf_count     (u_wq.wbuf_count),
    .wbuf_head_slot (u_wq.wbuf[u_wq.wbuf_rd_ptr].slot),
    .wbuf_next_slot (u_wq.wbuf[!u_wq.wbuf_rd_ptr].slot),
    .wbuf_valid     (u_wq.wbuf_valid),
    .wbuf_slot_0    (u_wq.wbuf[0].slot),
    .wbuf_slot_1    (u_wq.wbuf[1].slot),
    .fetch_read     (u_wq.fetch_v1),
    .fetch_slot     (u_wq.fetch_slot),
    .fetch_take     (u_wq.take),
    .ev0_dropped    (ev0_dropped),
    .ev1_dropped    (ev1_dropped),
    .evq_drop       (evq_drop),
    .post_reset     (post_reset),
    .arready        (s_axi_arready),
    .skid_valid     (u_ar.skid_valid),
    .skid_requester (u_ar.skid_requester),
    .ar_queued      (u_ar.queued),
    .ar_head_valid  (u_ar.head_valid),
    .ar_used        (ar_used),
    .split_take     (split_take),
    .split_line     (u_ar.sel.line),
    .aw_fire        (u_aw.aw_fire),
    .aw_ptr         (u_aw.aw_ptr),
    .aw_w_ptr       (u_aw.w_ptr),
    .aw_b_ptr       (u_aw.b_ptr),
    .aw_count       (u_aw.aw_count),
    .aw_entry_valid (u_aw.entry_valid),
    .w_request      (w_request),
    .w_fire         (w_fire),
    .w_line         (w_line),
    .w_slot         (u_wq.w_slot),
    .slot_line      (u_wq.line),
    .fwd_count      (u_wq.fwd_count),
    .alloc          (u_wq.alloc),
    .alloc_line     (alloc_line),
    .s1_mem         (s1_mem),
    .s1_line        (s1_line),
    .eq_w           (u_wq.eq_w),
    .s1_eq_w        (u_wq.s1_eq_w),
    .ret_head_tag   (u_ret.head.tag),
    .ret_fifo_tag   (u_ret.fifo[u_ret.rd_ptr].tag),
    .ret_head_due   (u_ret.head.due),
    .ret_fifo_due   (u_ret.fifo[u_ret.rd_ptr].due)
);
