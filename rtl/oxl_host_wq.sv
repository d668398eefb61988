// Write queue: 32 line slots with coalescing, merges and write data fetch
//
// A W beat or a scrub request is compared against every slot in the cycle it
// is taken. It coalesces into the unissued slot of its line or takes a free
// slot, and a partial slot asks for a merge read under its merge tag. A slot
// becomes eligible for its WR once its data is complete, no read waits to
// forward from it, no older read of its line is still unissued and no beat is
// on its way into the RAM. It is freed when its WR is broadcast, or when the
// scheduler drops it after a cancel.
module oxl_host_wq
  import oxl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   w_request,
    input  logic                   w_fire,
    input  logic [LINE_ADDR_W-1:0] w_line,
    input  logic [   AXI_ID_W-1:0] w_id,
    input  logic [ AXI_STRB_W-1:0] w_strb,
    input  logic [ AXI_DATA_W-1:0] w_data,
    output logic                   w_hold,
    output logic                   w_fwd_wait,
    output logic                   pend_set,
    output logic [   WQ_IDX_W-1:0] pend_slot,
    output logic [   WQ_DEPTH-1:0] resolve,
    output logic [   WQ_DEPTH-1:0] resolve_err,

    input  logic                   sreq_valid,
    input  logic [LINE_ADDR_W-1:0] sreq_line,
    output logic                   sreq_ready,

    input  logic                   s1_mem,
    input  logic [LINE_ADDR_W-1:0] s1_line,
    output logic                   fwd_hit,
    output logic [   WQ_IDX_W-1:0] fwd_slot,

    output logic [LINE_ADDR_W-1:0] alloc_line,
    input  logic [  ROB_DEPTH-1:0] war_match,
    input  logic                   rd_issue,
    input  logic [  ROB_IDX_W-1:0] rd_issue_tag,

    output logic                   merge_valid,
    output logic [   WQ_IDX_W-1:0] merge_slot,
    output logic [LINE_ADDR_W-1:0] merge_line,
    output logic [   AXI_ID_W-1:0] merge_id,
    input  logic                   merge_take,

    input  logic                fwd_launch,
    input  logic [WQ_IDX_W-1:0] fwd_launch_slot,
    output logic [WQ_DEPTH-1:0] src_ready,
    output logic [WQ_DEPTH-1:0] src_poison,
    output logic                fwd_port_free,
    output logic [  LINE_W-1:0] ram_rd_data,

    input  logic                wr_issue,
    input  logic [WQ_IDX_W-1:0] wr_issue_slot,
    output logic                enc_valid,
    output logic [  LINE_W-1:0] enc_data,

    input  logic                       dec_valid,
    input  dec_out_t                   dec,
    output logic     [LINE_ADDR_W-1:0] dec_line,
    output logic                       dec_scrub,
    output logic                       merge_fail,

    output logic [WQ_DEPTH-1:0] eligible,
    output logic [WQ_DEPTH-1:0] cancel,
    input  logic [WQ_DEPTH-1:0] locked,
    input  logic                drop_valid,
    input  logic [WQ_IDX_W-1:0] drop_slot,

    output logic                   req_valid,
    output line_req_t              req,
    output logic      [WQ_IDX_W:0] used
);

  localparam int unsigned FWD_W = ROB_IDX_W + 1;
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned FETCH_CYCLES = WRDATA_DELAY - ENC_LATENCY;

  // The fetch below is built for a three-cycle gap between WR and encoder input
  if (FETCH_CYCLES != 3) begin : g_fetch_check
    $error("oxl_host_wq: write data fetch assumes WRDATA_DELAY - ENC_LATENCY = 3");
  end

  typedef struct packed {
    logic [WQ_IDX_W-1:0]   slot;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } wbuf_t;

  // Slot state
  logic  [   WQ_DEPTH-1:0]                valid;
  logic  [   WQ_DEPTH-1:0]                issued;
  logic  [   WQ_DEPTH-1:0]                doomed;
  logic  [   WQ_DEPTH-1:0]                full;
  logic  [   WQ_DEPTH-1:0]                merge_req;
  logic  [   WQ_DEPTH-1:0]                merge_out;
  logic  [   WQ_DEPTH-1:0]                scrub;
  logic  [ AXI_STRB_W-1:0]                strb           [ WQ_DEPTH];
  logic  [LINE_ADDR_W-1:0]                line           [ WQ_DEPTH];
  logic  [   AXI_ID_W-1:0]                slot_id        [ WQ_DEPTH];
  logic  [      FWD_W-1:0]                fwd_count      [ WQ_DEPTH];
  logic  [   WQ_DEPTH-1:0][ROB_DEPTH-1:0] war;

  // Allocation compare
  logic                                   scrub_turn;
  logic                                   scrub_go;
  logic                                   scrub_alloc;
  logic  [   WQ_DEPTH-1:0]                live;
  logic  [   WQ_DEPTH-1:0]                line_eq_w;
  logic  [   WQ_DEPTH-1:0]                line_eq_s;
  logic  [   WQ_DEPTH-1:0]                line_eq;
  logic  [   WQ_DEPTH-1:0]                counted;
  logic  [   WQ_DEPTH-1:0]                hit;
  logic                                   hit_any;
  logic  [   WQ_IDX_W-1:0]                hit_idx;
  logic                                   fwd_busy;
  logic                                   hit_locked;
  logic                                   hit_merge_now;
  logic                                   s1_conflict;
  logic                                   free_any;
  logic  [   WQ_IDX_W-1:0]                free_idx;
  logic                                   hold_common;
  logic                                   w_alloc;
  logic                                   w_coal;
  logic                                   alloc;
  logic                                   alloc_full;
  logic  [ AXI_STRB_W-1:0]                coal_strb;
  logic                                   coal_full;
  logic  [  ROB_DEPTH-1:0]                rd_clear;

  // Split-stage forward compare
  logic  [   WQ_DEPTH-1:0]                s1_match;

  // Merge results
  logic                                   dec_merge;
  logic  [   WQ_IDX_W-1:0]                dec_slot;
  logic                                   m_poison;
  logic                                   m_strb_full;
  logic                                   m_marked_only;
  logic                                   m_fill;
  logic                                   m_drop;
  logic                                   m_scrub_cancel;
  logic  [    DEVICES-1:0]                m_mark_onehot;

  // Per-slot events
  logic  [   WQ_DEPTH-1:0]                issue_now;
  logic  [   WQ_DEPTH-1:0]                launch_now;
  logic  [   WQ_DEPTH-1:0]                drop_now;
  logic  [   WQ_DEPTH-1:0]                free_now;
  logic  [      FWD_W-1:0]                fwd_next       [ WQ_DEPTH];

  // W data buffer
  wbuf_t                                  wbuf           [BUF_DEPTH];
  logic  [            1:0]                wbuf_count;
  logic                                   wbuf_wr_ptr;
  logic                                   wbuf_rd_ptr;
  logic                                   wbuf_full;
  logic                                   wbuf_pop;
  logic  [   WQ_DEPTH-1:0]                w_pending;

  // Data fetch for WR
  logic                                   fetch_v1;
  logic  [   WQ_IDX_W-1:0]                fetch_slot;
  logic                                   fetch_v2;
  logic                                   enc_v;
  logic  [     LINE_W-1:0]                enc_q;

  // RAM ports
  logic                                   ram_wr_en;
  logic  [   WQ_IDX_W-1:0]                ram_wr_addr;
  logic  [     LINE_W-1:0]                ram_wr_data;
  logic  [     LINE_W-1:0]                ram_wr_mask;

  function automatic logic [LINE_W-1:0] byte_mask(input logic [AXI_STRB_W-1:0] bytes);
    logic [LINE_W-1:0] bits;
    for (int b = 0; b < AXI_STRB_W; b++) bits[8*b+:8] = {8{bytes[b]}};
    return bits;
  endfunction

  // Scrub requests take every other cycle while they wait
  assign scrub_go   = scrub_turn && sreq_valid;
  assign alloc_line = scrub_turn ? sreq_line : w_line;

  // The W line is compared on its own, so the tag block below holds in
  // scrub turns as well.
  always_comb begin
    hit_idx  = '0;
    free_idx = '0;
    for (int s = WQ_DEPTH - 1; s >= 0; s--) begin
      live[s]      = valid[s] && !issued[s] && !doomed[s];
      counted[s]   = valid[s] && (fwd_count[s] != '0);
      line_eq_w[s] = (line[s] == w_line);
      line_eq_s[s] = (line[s] == sreq_line);
      line_eq[s]   = scrub_turn ? line_eq_s[s] : line_eq_w[s];
      hit[s]       = live[s] && line_eq[s];
      if (hit[s]) hit_idx = WQ_IDX_W'(s);
      if (!valid[s]) free_idx = WQ_IDX_W'(s);
    end
  end

  assign fwd_busy = |(counted & line_eq);

  // A beat waiting on a forward count stops new tags for its line
  assign w_fwd_wait = w_request && (|(counted & line_eq_w));

  assign hit_any = |hit;
  assign free_any = !(&valid);
  assign hit_locked = |(hit & locked);
  assign dec_merge = dec_valid && (dec.tag[TAG_W-1:WQ_IDX_W] == MERGE_TAG_BASE[TAG_W-1:WQ_IDX_W]);
  assign dec_slot = dec.tag[WQ_IDX_W-1:0];
  assign hit_merge_now = dec_merge && hit[dec_slot];
  assign s1_conflict = s1_mem && (s1_line == alloc_line);

  // A beat waits while the line has readers to serve, a chosen WR, a merge
  // result landing this cycle, or a read between split and forward decision.
  assign hold_common = fwd_busy || hit_locked || hit_merge_now || s1_conflict ||
                       (!hit_any && !free_any);
  assign wbuf_full = (wbuf_count == 2'(BUF_DEPTH));
  assign w_hold = scrub_turn || hold_common || wbuf_full;

  // A scrub of a line that already has a live slot is done by that slot
  assign sreq_ready = scrub_go && (hit_any || !hold_common);
  assign scrub_alloc = scrub_go && !hit_any && !hold_common;

  assign w_alloc = w_fire && !hit_any;
  assign w_coal = w_fire && hit_any;
  assign alloc = w_alloc || scrub_alloc;
  assign alloc_full = w_alloc && (&w_strb);
  assign coal_strb = strb[hit_idx] | w_strb;
  assign coal_full = &coal_strb;
  assign rd_clear = rd_issue ? (ROB_DEPTH'(1) << rd_issue_tag) : '0;

  always_comb begin
    pend_set  = 1'b0;
    pend_slot = free_idx;
    if (w_alloc && !alloc_full) begin
      pend_set = 1'b1;
    end else if (w_coal && !full[hit_idx] && !coal_full) begin
      pend_set  = 1'b1;
      pend_slot = hit_idx;
    end
  end

  // Forward compare of the line in the split stage
  always_comb begin
    fwd_slot = '0;
    for (int s = WQ_DEPTH - 1; s >= 0; s--) begin
      s1_match[s] = s1_mem && live[s] && (line[s] == s1_line);
      if (s1_match[s]) fwd_slot = WQ_IDX_W'(s);
    end
  end
  assign fwd_hit = |s1_match;

  // Merge read requests
  always_comb begin
    merge_slot = '0;
    for (int s = WQ_DEPTH - 1; s >= 0; s--) begin
      if (merge_req[s]) merge_slot = WQ_IDX_W'(s);
    end
  end
  assign merge_valid = |merge_req;
  assign merge_line = line[merge_slot];
  assign merge_id = slot_id[merge_slot];

  // Merge result
  assign m_poison = (dec.status == LS_POISONED);
  assign m_strb_full = &strb[dec_slot];
  // The cancel uses the mark the line was decoded with, not the current one
  assign m_mark_onehot = DEVICES'(1) << dec.mark_dev;
  assign m_marked_only = dec.marked && ((dec.dev_mask & ~m_mark_onehot) == '0);
  assign m_fill = dec_merge && !m_poison && !m_strb_full;
  assign m_drop = dec_merge && m_poison && !m_strb_full;
  assign m_scrub_cancel = dec_merge && scrub[dec_slot] && !m_poison &&
                          ((dec.status == LS_CLEAN) || m_marked_only);
  assign merge_fail = m_drop && !scrub[dec_slot];
  assign dec_line = line[dec_slot];
  assign dec_scrub = scrub[dec_slot];

  // a lost line arrives poisoned, which is all the merge needs to know
  logic unused_lost;
  assign unused_lost = ^{dec.lost, dec.rank};

  always_comb begin
    resolve     = '0;
    resolve_err = '0;
    src_poison  = '0;
    if (dec_merge) resolve[dec_slot] = 1'b1;
    if (merge_fail) resolve_err[dec_slot] = 1'b1;
    if (m_drop) src_poison[dec_slot] = 1'b1;
    // a beat that fills the strobes before the merge read is sent ends the wait
    if (w_coal && coal_full && merge_req[hit_idx] && !(merge_take && (merge_slot == hit_idx))) begin
      resolve[hit_idx] = 1'b1;
    end
  end

  // Slot events
  always_comb begin
    for (int s = 0; s < WQ_DEPTH; s++) begin
      issue_now[s]  = wr_issue && (wr_issue_slot == WQ_IDX_W'(s));
      launch_now[s] = fwd_launch && (fwd_launch_slot == WQ_IDX_W'(s));
      drop_now[s]   = drop_valid && (drop_slot == WQ_IDX_W'(s));
      if (src_poison[s]) begin
        fwd_next[s] = '0;
      end else begin
        fwd_next[s] = fwd_count[s] + FWD_W'(s1_match[s]) - FWD_W'(launch_now[s]);
      end
      free_now[s] = drop_now[s] || ((issue_now[s] || issued[s]) && (fwd_next[s] == '0));
    end
  end

  // Scheduler view
  always_comb begin
    for (int s = 0; s < WQ_DEPTH; s++) begin
      eligible[s] = valid[s] && !issued[s] && !doomed[s] && full[s] && !merge_out[s] &&
                    (fwd_count[s] == '0) && (war[s] == '0) && !w_pending[s] &&
                    !(hit[s] && w_request && !scrub_turn);
      // a dropped slot may still have a beat waiting for the RAM port
      cancel[s] = valid[s] && doomed[s] && (fwd_count[s] == '0) && !w_pending[s];
      src_ready[s] = valid[s] && full[s] && !merge_out[s] && !w_pending[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid      <= '0;
      issued     <= '0;
      doomed     <= '0;
      full       <= '0;
      merge_req  <= '0;
      merge_out  <= '0;
      scrub      <= '0;
      war        <= '0;
      scrub_turn <= 1'b0;
      for (int s = 0; s < WQ_DEPTH; s++) begin
        fwd_count[s] <= '0;
      end
    end else begin
      scrub_turn <= sreq_valid && !scrub_turn;

      for (int s = 0; s < WQ_DEPTH; s++) begin
        war[s]       <= war[s] & ~rd_clear;
        fwd_count[s] <= fwd_next[s];
        if (free_now[s]) begin
          valid[s]  <= 1'b0;
          issued[s] <= 1'b0;
          doomed[s] <= 1'b0;
        end else if (issue_now[s]) begin
          issued[s] <= 1'b1;
        end
      end

      if (alloc) begin
        valid[free_idx]     <= 1'b1;
        issued[free_idx]    <= 1'b0;
        doomed[free_idx]    <= 1'b0;
        full[free_idx]      <= alloc_full;
        merge_req[free_idx] <= !alloc_full;
        merge_out[free_idx] <= 1'b0;
        scrub[free_idx]     <= scrub_alloc;
        strb[free_idx]      <= scrub_alloc ? '0 : w_strb;
        line[free_idx]      <= alloc_line;
        slot_id[free_idx]   <= scrub_alloc ? '0 : w_id;
        war[free_idx]       <= war_match & ~rd_clear;
      end

      if (w_coal) begin
        strb[hit_idx]  <= coal_strb;
        scrub[hit_idx] <= 1'b0;
        if (coal_full) begin
          full[hit_idx]      <= 1'b1;
          merge_req[hit_idx] <= 1'b0;
        end
      end

      if (merge_take) begin
        merge_req[merge_slot] <= 1'b0;
        merge_out[merge_slot] <= 1'b1;
      end

      if (dec_merge) begin
        merge_out[dec_slot] <= 1'b0;
        if (!m_poison) full[dec_slot] <= 1'b1;
        if (m_drop || m_scrub_cancel) doomed[dec_slot] <= 1'b1;
      end
    end
  end

  // W data buffer and RAM write port; merge fills win the port
  always_comb begin
    w_pending = '0;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (2'(i) < wbuf_count) w_pending[wbuf[wbuf_rd_ptr^1'(i)].slot] = 1'b1;
    end
  end

  assign wbuf_pop = !m_fill && (wbuf_count != 2'd0);

  always_comb begin
    ram_wr_en   = m_fill || wbuf_pop;
    ram_wr_addr = dec_slot;
    ram_wr_data = dec.data;
    ram_wr_mask = ~byte_mask(strb[dec_slot]);
    if (!m_fill) begin
      ram_wr_addr = wbuf[wbuf_rd_ptr].slot;
      ram_wr_data = wbuf[wbuf_rd_ptr].data;
      ram_wr_mask = byte_mask(wbuf[wbuf_rd_ptr].strb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbuf_count  <= '0;
      wbuf_wr_ptr <= 1'b0;
      wbuf_rd_ptr <= 1'b0;
    end else begin
      if (w_fire) wbuf_wr_ptr <= !wbuf_wr_ptr;
      if (wbuf_pop) wbuf_rd_ptr <= !wbuf_rd_ptr;
      wbuf_count <= wbuf_count + 2'(w_fire) - 2'(wbuf_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire)
      wbuf[wbuf_wr_ptr] <= '{slot: hit_any ? hit_idx : free_idx, strb: w_strb, data: w_data};
  end

  // WR data fetch: the RAM is read in the cycle after the broadcast, so a
  // slot freed by it and taken again at once is written only after the read.
  assign fwd_port_free = !fetch_v1;

  oxl_ram_1r1w #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch_v1 || fwd_launch),
      .rd_addr(fetch_v1 ? fetch_slot : fwd_launch_slot),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

  // The fetch stages have no reset, so a WR broadcast just before reset
  // still gets its data. Reset stops new WRs at the broadcast, and the
  // minimum reset length flushes these stages after power-up.
  always_ff @(posedge clk) begin
    fetch_v1   <= wr_issue;
    fetch_slot <= wr_issue_slot;
    fetch_v2   <= fetch_v1;
    enc_v      <= fetch_v2;
  end

  always_ff @(posedge clk) begin
    if (fetch_v2) enc_q <= ram_rd_data;
  end

  assign enc_valid = enc_v;
  assign enc_data  = enc_q;

  // Write descriptor, sent once per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req       <= '0;
      used      <= '0;
    end else begin
      req_valid <= alloc;
      if (alloc) begin
        req <= '{
            tag: WQ_TAG_BASE | TAG_W'(free_idx),
            kind: KIND_WRITE,
            axi_id: scrub_alloc ? '0 : w_id,
            line: alloc_line
        };
      end
      used <= ($bits(used))'($countones(valid));
    end
  end

endmodule
