// AXI4 host port: read and write queues, ordering and read return
//
// Bursts are cut into line requests, each with its tag: reorder-buffer slots
// for reads, write-queue slots and their merge reads for writes. Reads of a
// line with an unissued write slot take their data from that slot and never
// go to DRAM. Read data is placed in the reorder buffer and released in AR
// order per ARID, and write responses leave in AW order.
module oxl_host
  import oxl_pkg::*;
#(
    parameter int unsigned ROB_DEPTH_P = ROB_DEPTH,
    parameter int unsigned WQ_DEPTH_P = WQ_DEPTH,
    parameter int unsigned AR_QUEUE_DEPTH_P = AR_QUEUE_DEPTH,
    localparam int unsigned ROB_PTR_W = $clog2(ROB_DEPTH_P),
    localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH_P)
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    input logic phy_rd_valid,

    oxl_req_if.host   req,
    oxl_wq_if.host    wq,
    oxl_issue_if.host issue,
    oxl_ecc_if.host   ecc,
    oxl_scrub_if.host scrub,
    oxl_cfg_if.host   cfg
);

  localparam int unsigned EV0_DEPTH = 4;
  localparam int unsigned EV1_DEPTH = 8;

  // The tag layout is fixed, so the sizes can only shrink. The burst queue
  // keeps one entry in its head register and at least two in its FIFO.
  if ((ROB_DEPTH_P < 2) || (ROB_DEPTH_P > ROB_DEPTH) || (WQ_DEPTH_P < 2) ||
      (WQ_DEPTH_P > WQ_DEPTH) || (AR_QUEUE_DEPTH_P < 3)) begin : g_size_check
    $error("oxl_host: sizes out of range");
  end

  // Issue broadcast decode
  issue_t                                             col_cmd;
  logic                                               rd_issue;
  logic                                               rd_issue_rob;
  logic                                               wr_issue;

  // Read side
  logic                                               rob_free_valid;
  logic        [          ROB_PTR_W-1:0]              rob_free_idx;
  logic        [         REQUESTERS-1:0][ROB_PTR_W:0] rob_used_req;
  logic        [            ROB_PTR_W:0]              rob_used;
  logic                                               split_take;
  logic        [              REQ_W-1:0]              split_req;
  logic                                               s1_valid;
  logic                                               s1_next_mem;
  logic        [        LINE_ADDR_W-1:0]              s1_next_line;
  logic                                               s1_mem;
  logic        [          ROB_PTR_W-1:0]              s1_tag;
  logic        [           AXI_ID_W-1:0]              s1_id;
  logic        [        LINE_ADDR_W-1:0]              s1_line;
  logic                                               s1_last;
  logic        [                    1:0]              s1_resp;
  logic                                               fwd_hit;
  logic        [           WQ_PTR_W-1:0]              fwd_slot;
  logic                                               fwd_poison;
  logic        [                    7:0]              ar_used;
  logic        [        LINE_ADDR_W-1:0]              dec_rob_line;

  // Write side
  logic                                               w_request;
  logic                                               w_fire;
  logic        [        LINE_ADDR_W-1:0]              w_line;
  logic        [        LINE_ADDR_W-1:0]              w_line_next;
  logic        [           AXI_ID_W-1:0]              w_id;
  logic                                               wq_hold;
  logic                                               w_fwd_wait;
  logic                                               pend_set;
  logic        [           WQ_DEPTH_P-1:0]              pend_mask;
  logic        [           WQ_DEPTH_P-1:0]              resolve;
  logic        [           WQ_DEPTH_P-1:0]              resolve_err;
  logic        [        LINE_ADDR_W-1:0]              alloc_line;
  logic        [          ROB_DEPTH_P-1:0]              war_match;
  logic                                               merge_valid;
  logic        [           WQ_PTR_W-1:0]              merge_slot;
  logic        [        LINE_ADDR_W-1:0]              merge_line;
  logic        [           AXI_ID_W-1:0]              merge_id;
  logic                                               merge_take;
  logic                                               fwd_launch;
  logic        [           WQ_PTR_W-1:0]              fwd_launch_slot;
  logic        [           WQ_DEPTH_P-1:0]              src_ready;
  logic        [           WQ_DEPTH_P-1:0]              src_poison;
  logic                                               fwd_port_free;
  logic        [             LINE_W-1:0]              wq_rd_data;
  logic        [        LINE_ADDR_W-1:0]              dec_wq_line;
  logic                                               dec_wq_scrub;
  logic                                               merge_fail;
  logic        [             WQ_PTR_W:0]              wq_used;
  logic                                               aw_idle;
  logic        [         WQ_DEPTH_P-1:0]              wq_eligible;
  logic        [         WQ_DEPTH_P-1:0]              wq_cancel;

  // Events and reports
  logic                                               ev0_room;
  logic        [                    1:0]              ev0_push;
  err_record_t [                    1:0]              ev0_rec;
  logic        [$clog2(EV0_DEPTH+1)-1:0]              ev0_free;
  logic                                               ev0_dropped;
  logic        [                    1:0]              ev0_drop_count;
  logic        [                    2:0]              ev1_push;
  err_record_t [                    2:0]              ev1_rec;
  logic        [$clog2(EV1_DEPTH+1)-1:0]              ev1_free;
  logic                                               ev1_dropped;
  logic        [                    1:0]              ev1_drop_count;
  logic        [                    2:0]              drop_add;
  logic                                               evq_drop;
  logic        [                   15:0]              evq_drop_count;
  logic                                               stray;
  logic                                               post_reset;
  logic        [                   15:0]              post_reset_count;
  logic        [                   15:0]              bubble_count;
  logic        [                    6:0]              ret_pending;
  logic                                               dec_is_read;
  logic        [        LINE_ADDR_W-1:0]              dec_line;

  assign col_cmd = issue.slot[1];
  assign rd_issue = col_cmd.valid && (col_cmd.cmd == CMD_RD);
  assign rd_issue_rob = rd_issue && !col_cmd.tag[TAG_W-1];
  assign wr_issue     = col_cmd.valid && (col_cmd.cmd == CMD_WR) &&
                        (col_cmd.tag[TAG_W-1:WQ_IDX_W] == WQ_TAG_BASE[TAG_W-1:WQ_IDX_W]);

  // Read path
  oxl_host_ar #(
      .ROB_DEPTH_P     (ROB_DEPTH_P),
      .WQ_DEPTH_P      (WQ_DEPTH_P),
      .AR_QUEUE_DEPTH_P(AR_QUEUE_DEPTH_P)
  ) u_ar (
      .clk           (clk),
      .rst_n         (rst_n),
      .arid          (s_axi_arid),
      .araddr        (s_axi_araddr),
      .arlen         (s_axi_arlen),
      .arsize        (s_axi_arsize),
      .arburst       (s_axi_arburst),
      .arvalid       (s_axi_arvalid),
      .arready       (s_axi_arready),
      .ev_valid      (ev0_push[1]),
      .ev_rec        (ev0_rec[1]),
      .req_id_lsb    (cfg.cfg.req_id_lsb),
      .rob_cap       (cfg.cfg.rob_cap),
      .rob_free_valid(rob_free_valid),
      .rob_free_idx  (rob_free_idx),
      .rob_used      (rob_used_req),
      .split_take    (split_take),
      .split_req     (split_req),
      .s1_next_mem   (s1_next_mem),
      .s1_next_line  (s1_next_line),
      .s1_valid      (s1_valid),
      .s1_mem        (s1_mem),
      .s1_tag        (s1_tag),
      .s1_id         (s1_id),
      .s1_line       (s1_line),
      .s1_last       (s1_last),
      .s1_resp       (s1_resp),
      .fwd_hit       (fwd_hit),
      .tag_block     (w_fwd_wait),
      .tag_block_line(w_line),
      .merge_valid   (merge_valid),
      .merge_slot    (merge_slot),
      .merge_line    (merge_line),
      .merge_id      (merge_id),
      .merge_take    (merge_take),
      .rd_valid      (req.rd_valid),
      .rd            (req.rd),
      .ar_used       (ar_used)
  );

  oxl_host_rob #(
      .ROB_DEPTH_P(ROB_DEPTH_P),
      .WQ_DEPTH_P (WQ_DEPTH_P)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_valid     (rob_free_valid),
      .free_idx       (rob_free_idx),
      .split_take     (split_take),
      .split_req      (split_req),
      .used_req       (rob_used_req),
      .used           (rob_used),
      .s1_valid       (s1_valid),
      .s1_tag         (s1_tag),
      .s1_id          (s1_id),
      .s1_line        (s1_line),
      .s1_last        (s1_last),
      .s1_resp        (s1_resp),
      .s1_fwd         (fwd_hit),
      .s1_fwd_slot    (fwd_slot),
      .s1_fwd_poison  (fwd_poison),
      .rd_issue       (rd_issue_rob),
      .rd_issue_tag   (col_cmd.tag[ROB_PTR_W-1:0]),
      .war_line       (alloc_line),
      .war_match      (war_match),
      .dec_valid      (ecc.dec_valid),
      .dec            (ecc.dec),
      .dec_sel        (ecc.dec_rob_sel[ROB_DEPTH_P-1:0]),
      .dec_line       (dec_rob_line),
      .src_ready      (src_ready),
      .src_poison     (src_poison),
      .fwd_port_free  (fwd_port_free),
      .fwd_launch     (fwd_launch),
      .fwd_launch_slot(fwd_launch_slot),
      .wq_rd_data     (wq_rd_data),
      .fwd_wait       (cfg.cfg.fwd_wait),
      .bubble         (issue.bubble),
      .bubble_req     (issue.bubble_req),
      .rid            (s_axi_rid),
      .rdata          (s_axi_rdata),
      .rresp          (s_axi_rresp),
      .rlast          (s_axi_rlast),
      .rvalid         (s_axi_rvalid),
      .rready         (s_axi_rready)
  );

  // Write path
  oxl_host_aw #(
      .WQ_DEPTH_P(WQ_DEPTH_P)
  ) u_aw (
      .clk        (clk),
      .rst_n      (rst_n),
      .awid       (s_axi_awid),
      .awaddr     (s_axi_awaddr),
      .awlen      (s_axi_awlen),
      .awsize     (s_axi_awsize),
      .awburst    (s_axi_awburst),
      .awvalid    (s_axi_awvalid),
      .awready    (s_axi_awready),
      .wvalid     (s_axi_wvalid),
      .wready     (s_axi_wready),
      .bid        (s_axi_bid),
      .bresp      (s_axi_bresp),
      .bvalid     (s_axi_bvalid),
      .bready     (s_axi_bready),
      .ev_room    (ev0_room),
      .ev_valid   (ev0_push[0]),
      .ev_rec     (ev0_rec[0]),
      .w_hold     (wq_hold),
      .w_request  (w_request),
      .w_fire     (w_fire),
      .w_line     (w_line),
      .w_line_next(w_line_next),
      .w_id       (w_id),
      .pend_set   (pend_set),
      .pend_mask  (pend_mask),
      .resolve    (resolve),
      .resolve_err(resolve_err),
      .idle       (aw_idle)
  );

  oxl_host_wq #(
      .ROB_DEPTH_P(ROB_DEPTH_P),
      .WQ_DEPTH_P (WQ_DEPTH_P)
  ) u_wq (
      .clk            (clk),
      .rst_n          (rst_n),
      .w_request      (w_request),
      .w_fire         (w_fire),
      .w_line         (w_line),
      .w_line_next    (w_line_next),
      .w_id           (w_id),
      .w_strb         (s_axi_wstrb),
      .w_data         (s_axi_wdata),
      .w_hold         (wq_hold),
      .w_fwd_wait     (w_fwd_wait),
      .pend_set       (pend_set),
      .pend_mask      (pend_mask),
      .resolve        (resolve),
      .resolve_err    (resolve_err),
      .sreq_valid     (scrub.sreq_valid),
      .sreq_line      (scrub.sreq_line),
      .sreq_ready     (scrub.sreq_ready),
      .s1_mem         (s1_mem),
      .s1_line        (s1_line),
      .s1_next_mem    (s1_next_mem),
      .s1_next_line   (s1_next_line),
      .fwd_hit        (fwd_hit),
      .fwd_slot       (fwd_slot),
      .fwd_poison     (fwd_poison),
      .alloc_line     (alloc_line),
      .war_match      (war_match),
      .rd_issue       (rd_issue_rob),
      .rd_issue_tag   (col_cmd.tag[ROB_PTR_W-1:0]),
      .merge_valid    (merge_valid),
      .merge_slot     (merge_slot),
      .merge_line     (merge_line),
      .merge_id       (merge_id),
      .merge_take     (merge_take),
      .fwd_launch     (fwd_launch),
      .fwd_launch_slot(fwd_launch_slot),
      .src_ready      (src_ready),
      .src_poison     (src_poison),
      .fwd_port_free  (fwd_port_free),
      .ram_rd_data    (wq_rd_data),
      .wr_issue       (wr_issue),
      .wr_issue_slot  (col_cmd.tag[WQ_PTR_W-1:0]),
      .enc_valid      (ecc.enc_valid),
      .enc_data       (ecc.enc_data),
      .dec_valid      (ecc.dec_valid),
      .dec            (ecc.dec),
      .dec_sel        (ecc.dec_merge_sel[WQ_DEPTH_P-1:0]),
      .dec_line       (dec_wq_line),
      .dec_scrub      (dec_wq_scrub),
      .merge_fail     (merge_fail),
      .eligible       (wq_eligible),
      .cancel         (wq_cancel),
      .drop_valid     (wq.drop_valid),
      .drop_slot      (wq.drop_slot[WQ_PTR_W-1:0]),
      .req_valid      (req.wr_valid),
      .req            (req.wr),
      .used           (wq_used)
  );

  // Slots past a reduced write queue are never offered
  assign wq.eligible = WQ_DEPTH'(wq_eligible);
  assign wq.cancel   = WQ_DEPTH'(wq_cancel);

  // Read return
  oxl_host_ret u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_latency   (cfg.cfg.rd_latency),
      .rd_issue     (rd_issue),
      .rd_issue_tag (col_cmd.tag),
      .rd_issue_rank(col_cmd.rank),
      .bubble       (issue.bubble),
      .phy_rd_valid (phy_rd_valid),
      .ret_valid    (ecc.ret_valid),
      .ret          (ecc.ret),
      .stray        (stray),
      .post_reset   (post_reset),
      .pending      (ret_pending)
  );

  // Line reports to scrub, one cycle after the decoded line. The empty entry
  // of a column bubble is not a line.
  assign dec_is_read = !ecc.dec.tag[TAG_W-1];
  assign dec_line    = dec_is_read ? dec_rob_line : dec_wq_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub.rep_valid <= 1'b0;
      scrub.rep       <= '0;
    end else begin
      scrub.rep_valid <= ecc.dec_valid && !ecc.dec.bubble;
      if (ecc.dec_valid) begin
        scrub.rep <= '{
            src: dec_is_read ? SRC_AXI_READ : (dec_wq_scrub ? SRC_SCRUB : SRC_MERGE),
            status: ecc.dec.status,
            lost: ecc.dec.lost,
            marked: ecc.dec.marked,
            mark_dev: ecc.dec.mark_dev,
            dev_mask: ecc.dec.dev_mask,
            rank: ecc.dec.rank,
            line: dec_line
        };
      end
    end
  end

  // AXI request errors. AW waits for two free entries and AR for none, so
  // one entry is always free at the start of a cycle for the AR event.
  assign ev0_room = (ev0_free >= 2);

  oxl_host_evq #(
      .DEPTH (EV0_DEPTH),
      .PUSHES(2)
  ) u_ev0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ev0_push),
      .push_rec  (ev0_rec),
      .out_valid (scrub.ev_valid[0]),
      .out_rec   (scrub.ev[0]),
      .free_count(ev0_free),
      .dropped   (ev0_dropped),
      .drop_count(ev0_drop_count)
  );

  // PHY errors and failed merges
  assign ev1_push[0] = stray;
  assign ev1_push[1] = ecc.dec_valid && ecc.dec.lost && !ecc.dec.bubble;
  assign ev1_push[2] = merge_fail;

  always_comb begin
    ev1_rec             = '0;
    ev1_rec[0].kind     = EV_PHY_STRAY;
    ev1_rec[1].kind     = EV_PHY_LOST;
    ev1_rec[1].addr     = line_to_addr(dec_line);
    ev1_rec[1].rank     = ecc.dec.rank;
    ev1_rec[2].kind     = EV_UNCORR_MERGE;
    ev1_rec[2].addr     = line_to_addr(dec_wq_line);
    ev1_rec[2].rank     = ecc.dec.rank;
    ev1_rec[2].dev_mask = ecc.dec.dev_mask;
  end

  oxl_host_evq #(
      .DEPTH (EV1_DEPTH),
      .PUSHES(3)
  ) u_ev1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ev1_push),
      .push_rec  (ev1_rec),
      .out_valid (scrub.ev_valid[1]),
      .out_rec   (scrub.ev[1]),
      .free_count(ev1_free),
      .dropped   (ev1_dropped),
      .drop_count(ev1_drop_count)
  );

  // PHY events cannot wait and the decoder does not stall, so a full queue
  // drops the newest events and counts them.
  assign drop_add = 3'(ev0_drop_count) + 3'(ev1_drop_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evq_drop         <= 1'b0;
      evq_drop_count   <= '0;
      post_reset_count <= '0;
      bubble_count     <= '0;
    end else begin
      evq_drop <= (drop_add != '0);

      // A clear restarts every counter from the events of its own cycle.
      if (cfg.pulse.cnt_clear) begin
        evq_drop_count   <= 16'(drop_add);
        post_reset_count <= 16'(post_reset);
        bubble_count     <= 16'(issue.bubble);
      end else begin
        if ((17'(evq_drop_count) + 17'(drop_add)) > 17'hffff) evq_drop_count <= 16'hffff;
        else evq_drop_count <= evq_drop_count + 16'(drop_add);
        if (post_reset && (post_reset_count != 16'hffff))
          post_reset_count <= post_reset_count + 1'b1;
        if (issue.bubble && (bubble_count != 16'hffff)) bubble_count <= bubble_count + 1'b1;
      end
    end
  end

  // Status
  always_comb begin
    cfg.host_st = '0;
    cfg.host_st.rob_used = (ROB_IDX_W + 1)'(rob_used);
    cfg.host_st.wq_used = (WQ_IDX_W + 1)'(wq_used);
    cfg.host_st.ar_used = ar_used;
    cfg.host_st.evq_drop = evq_drop;
    cfg.host_st.evq_drop_count = evq_drop_count;
    cfg.host_st.post_reset_count = post_reset_count;
    cfg.host_st.bubble_count = bubble_count;
    cfg.host_st.idle     = (rob_used == '0) && (wq_used == '0) && (ar_used == '0) && aw_idle &&
                           (ret_pending == '0) && !s1_valid && !req.rd_valid && !req.wr_valid;
  end


  logic unused_host;
  assign unused_host = ^{s_axi_wlast, cfg.pulse, ev1_free, ev0_dropped, ev1_dropped,
                        issue.slot[0], col_cmd.bank, col_cmd.row, col_cmd.col, col_cmd.ap,
                        col_cmd.phase, ecc.mark_valid, ecc.mark_dev};

endmodule
