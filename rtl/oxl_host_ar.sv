// Read burst table, line splitter and read request port
//
// Accepted AR bursts wait in a 16-entry table that holds only address,
// length, ID and requester. The splitter serves the requesters in turn, takes
// one line a cycle from the oldest burst of the chosen requester and gives it
// a reorder-buffer tag. In the next stage the write queue says whether an
// unissued slot will forward the line; if not, the line goes to oxl_map from
// the output stage, which it shares with the merge reads of the write queue.
module oxl_host_ar
  import oxl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,

    input  logic        ev_room,
    output logic        ev_valid,
    output err_record_t ev_rec,

    input logic [2:0] req_id_lsb,
    input logic [6:0] rob_cap,

    input  logic                               rob_free_valid,
    input  logic [ ROB_IDX_W-1:0]              rob_free_idx,
    input  logic [REQUESTERS-1:0][ROB_IDX_W:0] rob_used,
    output logic                               split_take,
    output logic [     REQ_W-1:0]              split_req,

    output logic                   s1_valid,
    output logic                   s1_mem,
    output logic [  ROB_IDX_W-1:0] s1_tag,
    output logic [   AXI_ID_W-1:0] s1_id,
    output logic [LINE_ADDR_W-1:0] s1_line,
    output logic                   s1_last,
    output logic [            1:0] s1_resp,
    input  logic                   fwd_hit,

    input  logic [LINE_ADDR_W-1:0] w_line,
    input  logic                   w_request,
    output logic                   range_hold,

    input  logic                   merge_valid,
    input  logic [   WQ_IDX_W-1:0] merge_slot,
    input  logic [LINE_ADDR_W-1:0] merge_line,
    input  logic [   AXI_ID_W-1:0] merge_id,
    output logic                   merge_take,

    output logic      rd_valid,
    output line_req_t rd,

    output logic [4:0] ar_used
);

  localparam int unsigned AR_PTR_W = $clog2(AR_TABLE_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [REQ_W-1:0]       requester;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             remaining;
    logic [5:0]             wrap_mask;
    logic [1:0]             resp;
    logic [5:0]             low_first;
    logic [5:0]             low_last;
  } ar_entry_t;

  ar_entry_t                                          entry        [AR_TABLE_DEPTH];
  logic      [AR_TABLE_DEPTH-1:0]                     entry_valid;
  logic      [AR_TABLE_DEPTH-1:0][AR_TABLE_DEPTH-1:0] older;

  logic      [               1:0]                     ar_resp;
  logic      [   LINE_ADDR_W-1:0]                     ar_line;
  logic      [               5:0]                     ar_wrap_mask;
  logic                                               ar_fire;
  logic      [      AR_PTR_W-1:0]                     alloc_idx;
  logic                                               table_full;
  logic      [               7:0]                     id_shifted;
  logic      [         REQ_W-1:0]                     ar_requester;

  logic      [AR_TABLE_DEPTH-1:0]                     head;
  logic      [    REQUESTERS-1:0]                     has_burst;
  logic      [    REQUESTERS-1:0]                     req_ready;
  logic      [    REQUESTERS-1:0]                     req_blocking;
  logic      [    REQUESTERS-1:0]                     req_pick;
  logic      [AR_TABLE_DEPTH-1:0]                     range_match;
  logic      [AR_TABLE_DEPTH-1:0]                     blocking;
  logic      [         REQ_W-1:0]                     rr_ptr;
  logic      [         REQ_W-1:0]                     grant;
  logic                                               grant_any;
  logic      [AR_TABLE_DEPTH-1:0]                     pick;
  ar_entry_t                                          sel;
  logic      [               5:0]                     sel_low_next;
  logic                                               sel_done;
  logic                                               merge_starve;
  logic                                               s1_dram;

  // AR accept
  oxl_host_axchk u_archk (
      .addr     (araddr),
      .len      (arlen),
      .size     (arsize),
      .burst    (arburst),
      .resp     (ar_resp),
      .line     (ar_line),
      .wrap_mask(ar_wrap_mask)
  );

  assign table_full = &entry_valid;
  assign arready = !table_full && ev_room;
  assign ar_fire = arvalid && arready;
  assign id_shifted = arid >> req_id_lsb;
  assign ar_requester = id_shifted[REQ_W-1:0];

  logic unused_id;
  assign unused_id = ^id_shifted[7:REQ_W];

  always_comb begin
    alloc_idx = '0;
    for (int e = AR_TABLE_DEPTH - 1; e >= 0; e--) begin
      if (!entry_valid[e]) alloc_idx = AR_PTR_W'(e);
    end
  end

  assign ev_valid = ar_fire && (ar_resp != RESP_OKAY);
  always_comb begin
    ev_rec      = '0;
    ev_rec.kind = (ar_resp == RESP_DECERR) ? EV_AXI_DECERR : EV_AXI_SLVERR;
    ev_rec.addr = araddr;
  end

  // Oldest burst of each requester
  always_comb begin
    for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
      logic [AR_TABLE_DEPTH-1:0] same;
      for (int f = 0; f < AR_TABLE_DEPTH; f++) begin
        same[f] = entry_valid[f] && (entry[f].requester == entry[e].requester);
      end
      head[e] = entry_valid[e] && ((older[e] & same) == '0);
    end
  end

  always_comb begin
    has_burst = '0;
    for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
      if (head[e]) has_burst[entry[e].requester] = 1'b1;
    end
    req_blocking = '0;
    for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
      if (blocking[e] && entry_valid[e]) req_blocking[entry[e].requester] = 1'b1;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      req_ready[r] = has_burst[r] && ({1'b0, rob_used[r]} < {1'b0, rob_cap});
    end
    // Requesters whose bursts hold a W beat go first, so a write is not starved
    // by reads that keep arriving behind it.
    req_pick = ((req_ready & req_blocking) != '0) ? (req_ready & req_blocking) : req_ready;
  end

  // Round-robin over requesters
  always_comb begin
    grant = '0;
    grant_any = 1'b0;
    for (int i = REQUESTERS - 1; i >= 0; i--) begin
      logic [REQ_W-1:0] candidate;
      candidate = rr_ptr + REQ_W'(i);
      if (req_pick[candidate]) begin
        grant = candidate;
        grant_any = 1'b1;
      end
    end
  end

  assign split_take = grant_any && rob_free_valid && !merge_starve;
  assign split_req  = grant;

  always_comb begin
    sel = '0;
    for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
      pick[e] = head[e] && (entry[e].requester == grant);
      if (pick[e]) sel = sel | entry[e];
    end
  end

  assign sel_done = (sel.remaining == 8'd0);
  assign sel_low_next = (sel.line[5:0] & ~sel.wrap_mask) | ((sel.line[5:0] + 6'd1) & sel.wrap_mask);

  // Untagged line ranges hold W beats
  always_comb begin
    for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
      range_match[e] = entry_valid[e] && (entry[e].resp == RESP_OKAY) &&
                       (entry[e].line[LINE_ADDR_W-1:6] == w_line[LINE_ADDR_W-1:6]) &&
                       (w_line[5:0] >= entry[e].low_first) && (w_line[5:0] <= entry[e].low_last);
    end
  end
  assign range_hold = |range_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocking <= '0;
    end else begin
      blocking <= w_request ? range_match : '0;
    end
  end

  // Burst table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      older       <= '0;
      rr_ptr      <= '0;
      ar_used     <= '0;
    end else begin
      if (split_take) begin
        rr_ptr <= grant + 1'b1;
        for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
          if (pick[e]) begin
            if (sel_done) begin
              entry_valid[e] <= 1'b0;
            end else begin
              entry[e].remaining <= sel.remaining - 1'b1;
              entry[e].line[5:0] <= sel_low_next;
              if (sel.wrap_mask == 6'h3f) entry[e].low_first <= sel_low_next;
            end
          end
        end
      end

      if (ar_fire) begin
        entry[alloc_idx] <= '{
            id: arid,
            requester: ar_requester,
            line: ar_line,
            remaining: arlen,
            wrap_mask: ar_wrap_mask,
            resp: ar_resp,
            low_first: (ar_wrap_mask == 6'h3f) ? ar_line[5:0] : (ar_line[5:0] & ~ar_wrap_mask),
            low_last:
            (
            ar_wrap_mask == 6'h3f
            ) ?
            (ar_line[5:0] + arlen[5:0])
            : (
            ar_line[5:0] | ar_wrap_mask
            )
        };
        entry_valid[alloc_idx] <= 1'b1;
        for (int e = 0; e < AR_TABLE_DEPTH; e++) begin
          older[e][alloc_idx] <= 1'b0;
        end
        older[alloc_idx] <= entry_valid;
      end

      ar_used <= ar_used + 5'(ar_fire) - 5'(split_take && sel_done);
    end
  end

  // Split stage register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_tag   <= '0;
      s1_id    <= '0;
      s1_line  <= '0;
      s1_last  <= 1'b0;
      s1_resp  <= RESP_OKAY;
    end else begin
      s1_valid <= split_take;
      if (split_take) begin
        s1_tag  <= rob_free_idx;
        s1_id   <= sel.id;
        s1_line <= sel.line;
        s1_last <= sel_done;
        s1_resp <= sel.resp;
      end
    end
  end

  assign s1_mem = s1_valid && (s1_resp == RESP_OKAY);

  // Output stage: DRAM reads and merge reads share the rd port
  assign s1_dram = s1_mem && !fwd_hit;
  assign merge_take = merge_valid && !s1_dram;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid     <= 1'b0;
      rd           <= '0;
      merge_starve <= 1'b0;
    end else begin
      rd_valid <= s1_dram || merge_valid;
      if (s1_dram) begin
        rd <= '{tag: TAG_W'(s1_tag), kind: KIND_READ, axi_id: s1_id, line: s1_line};
      end else if (merge_valid) begin
        rd <= '{
            tag: MERGE_TAG_BASE | TAG_W'(merge_slot),
            kind: KIND_MERGE,
            axi_id: merge_id,
            line: merge_line
        };
      end
      // A waiting merge makes the splitter skip a cycle
      merge_starve <= merge_valid && s1_dram;
    end
  end

endmodule
