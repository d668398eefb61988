// Read burst queues, line splitter and read request port
//
// Accepted AR bursts wait in a queue of their own requester, as address,
// length and ID only. The splitter serves the requesters in turn, one line a
// cycle from the head burst of the chosen requester, and gives the line a
// reorder-buffer tag, which is where the read is ordered. In the
// next cycle the write queue says whether an unissued slot forwards the line.
// If not, the line goes to the registered request port toward oxl_map, which
// it shares with merge reads.
module oxl_host_ar
  import oxl_pkg::*;
#(
    parameter int unsigned ROB_DEPTH_P = ROB_DEPTH,
    parameter int unsigned WQ_DEPTH_P = WQ_DEPTH,
    parameter int unsigned AR_QUEUE_DEPTH_P = AR_QUEUE_DEPTH,
    localparam int unsigned ROB_PTR_W = $clog2(ROB_DEPTH_P),
    localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH_P)
)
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

    output logic        ev_valid,
    output err_record_t ev_rec,

    input logic [2:0] req_id_lsb,
    input logic [6:0] rob_cap,

    input  logic                               rob_free_valid,
    input  logic [ ROB_PTR_W-1:0]              rob_free_idx,
    input  logic [REQUESTERS-1:0][ROB_PTR_W:0] rob_used,
    output logic                               split_take,
    output logic [     REQ_W-1:0]              split_req,

    output logic                   s1_next_mem,
    output logic [LINE_ADDR_W-1:0] s1_next_line,

    output logic                   s1_valid,
    output logic                   s1_mem,
    output logic [  ROB_PTR_W-1:0] s1_tag,
    output logic [   AXI_ID_W-1:0] s1_id,
    output logic [LINE_ADDR_W-1:0] s1_line,
    output logic                   s1_last,
    output logic [            1:0] s1_resp,
    input  logic                   fwd_hit,

    input logic                   tag_block,
    input logic [LINE_ADDR_W-1:0] tag_block_line,

    input  logic                   merge_valid,
    input  logic [   WQ_PTR_W-1:0] merge_slot,
    input  logic [LINE_ADDR_W-1:0] merge_line,
    input  logic [   AXI_ID_W-1:0] merge_id,
    output logic                   merge_take,

    output logic      rd_valid,
    output line_req_t rd,

    output logic [7:0] ar_used
);

  localparam int unsigned FIFO_DEPTH = AR_QUEUE_DEPTH_P - 1;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = $clog2(AR_QUEUE_DEPTH_P + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             remaining;
    logic [5:0]             wrap_mask;
    logic [1:0]             resp;
  } burst_t;

  // AR accept and skid register
  logic   [            1:0]              ar_resp;
  logic   [LINE_ADDR_W-1:0]              ar_line;
  logic   [            5:0]              ar_wrap_mask;
  logic                                  ar_fire;
  logic   [            7:0]              id_shifted;
  logic   [      REQ_W-1:0]              ar_requester;
  burst_t                                ar_burst;
  logic                                  skid_valid;
  logic   [      REQ_W-1:0]              skid_requester;
  burst_t                                skid;
  logic                                  in_valid;
  logic   [      REQ_W-1:0]              in_requester;
  burst_t                                in_burst;

  // Queues: a head register in front of a FIFO
  logic   [ REQUESTERS-1:0]              head_valid;
  burst_t                                head           [REQUESTERS];
  logic   [ REQUESTERS-1:0][COUNT_W-1:0] queued;
  logic   [ REQUESTERS-1:0]              room;

  // Splitter
  logic   [ REQUESTERS-1:0]              blocked;
  logic   [ REQUESTERS-1:0]              req_ready;
  logic   [      REQ_W-1:0]              rr_ptr;
  logic   [      REQ_W-1:0]              grant;
  logic                                  grant_any;
  burst_t                                sel;
  logic                                  sel_done;
  logic                                  merge_starve;
  logic                                  s1_dram;

  function automatic logic [FIFO_PTR_W-1:0] ptr_next(input logic [FIFO_PTR_W-1:0] ptr);
    return (ptr == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The requester field position and the slot cap are registered here, so
  // the AR path starts at a flop and not at the register block.
  logic [2:0] req_id_lsb_q;
  logic [6:0] rob_cap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_id_lsb_q <= '0;
      rob_cap_q    <= '0;
    end else begin
      req_id_lsb_q <= req_id_lsb;
      rob_cap_q    <= rob_cap;
    end
  end

  // The tag block is taken one cycle late. It comes from WVALID through the
  // write-queue compare, and used directly it would run on into the queue
  // heads through the arbiter. A read tagged in the first cycle of a hold
  // simply joins that hold.
  logic                   tag_block_q;
  logic [LINE_ADDR_W-1:0] tag_block_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_block_q      <= 1'b0;
      tag_block_line_q <= '0;
    end else begin
      tag_block_q      <= tag_block;
      tag_block_line_q <= tag_block_line;
    end
  end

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

  assign id_shifted   = arid >> req_id_lsb_q;
  assign ar_requester = id_shifted[REQ_W-1:0];

  logic unused_id;
  assign unused_id = ^id_shifted[7:REQ_W];

  assign ar_burst = '{
          id: arid,
          line: ar_line,
          remaining: arlen,
          wrap_mask: ar_wrap_mask,
          resp: ar_resp
      };

  // ARREADY is the inverted skid valid. The skid only drains on registered
  // queue counts, so nothing from the AR inputs reaches ARREADY.
  assign arready = !skid_valid;
  assign ar_fire = arvalid && arready;

  always_comb begin
    in_valid     = 1'b0;
    in_requester = ar_requester;
    in_burst     = ar_burst;
    if (skid_valid) begin
      in_valid     = room[skid_requester];
      in_requester = skid_requester;
      in_burst     = skid;
    end else if (ar_fire) begin
      in_valid = room[ar_requester];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid     <= 1'b0;
      skid_requester <= '0;
    end else if (skid_valid) begin
      if (room[skid_requester]) skid_valid <= 1'b0;
    end else if (ar_fire && !room[ar_requester]) begin
      skid_valid     <= 1'b1;
      skid_requester <= ar_requester;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid && ar_fire) skid <= ar_burst;
  end

  assign ev_valid = ar_fire && (ar_resp != RESP_OKAY);
  always_comb begin
    ev_rec      = '0;
    ev_rec.kind = (ar_resp == RESP_DECERR) ? EV_AXI_DECERR : EV_AXI_SLVERR;
    ev_rec.addr = araddr;
  end

  // Round-robin over requesters
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      blocked[r]   = tag_block_q && (head[r].line == tag_block_line_q);
      req_ready[r] = head_valid[r] && !blocked[r] && (8'(rob_used[r]) < 8'(rob_cap_q));
    end
  end

  always_comb begin
    grant = '0;
    grant_any = 1'b0;
    for (int i = REQUESTERS - 1; i >= 0; i--) begin
      logic [REQ_W-1:0] candidate;
      candidate = rr_ptr + REQ_W'(i);
      if (req_ready[candidate]) begin
        grant = candidate;
        grant_any = 1'b1;
      end
    end
  end

  assign split_take = grant_any && rob_free_valid && !merge_starve;
  assign split_req = grant;
  assign sel = head[grant];
  assign sel_done = (sel.remaining == 8'd0);

  // the wrap mask is applied by each queue to its own head
  logic unused_sel_wrap;
  assign unused_sel_wrap = ^sel.wrap_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) rr_ptr <= '0;
    else if (split_take) rr_ptr <= grant + 1'b1;
  end

  // Burst queues
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_queue
    burst_t                  entry        [FIFO_DEPTH];
    burst_t                  head_q;
    logic                    head_valid_q;
    logic   [FIFO_PTR_W-1:0] rd_ptr;
    logic   [FIFO_PTR_W-1:0] wr_ptr;
    logic   [   COUNT_W-1:0] count;
    logic                    push;
    logic                    step;
    logic                    last;
    logic   [           5:0] low_next;
    logic                    done;
    logic                    head_free;
    logic                    pop;
    logic                    push_fifo;

    assign push          = in_valid && (in_requester == REQ_W'(r));
    assign step          = split_take && (grant == REQ_W'(r));
    assign last          = (head_q.remaining == 8'd0);
    assign low_next      = (head_q.line[5:0] & ~head_q.wrap_mask) |
                           ((head_q.line[5:0] + 6'd1) & head_q.wrap_mask);
    assign done          = step && last;
    assign head_free     = !head_valid_q || done;
    assign pop           = head_free && (count != '0);
    assign push_fifo     = push && !(head_free && (count == '0));

    assign head[r]       = head_q;
    assign head_valid[r] = head_valid_q;
    assign queued[r]     = count + COUNT_W'(head_valid_q);
    assign room[r]       = (queued[r] != COUNT_W'(AR_QUEUE_DEPTH_P));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
        rd_ptr       <= '0;
        wr_ptr       <= '0;
        count        <= '0;
      end else begin
        if (head_free) head_valid_q <= pop || push;
        if (pop) rd_ptr <= ptr_next(rd_ptr);
        if (push_fifo) wr_ptr <= ptr_next(wr_ptr);
        count <= count + COUNT_W'(push_fifo) - COUNT_W'(pop);
      end
    end

    // The entry at wr_ptr is unused whenever a push is allowed, so it is
    // written on every push, also one that goes straight to the head. This
    // keeps the split decision off the entry write enables.
    always_ff @(posedge clk) begin
      if (pop) begin
        head_q <= entry[rd_ptr];
      end else if (head_free && push) begin
        head_q <= in_burst;
      end else if (step) begin
        head_q.remaining <= head_q.remaining - 1'b1;
        head_q.line[5:0] <= low_next;
      end
      if (push) entry[wr_ptr] <= in_burst;
    end
  end

  // Accepted bursts that still have lines without a tag, skid included
  always_ff @(posedge clk) begin
    if (!rst_n) ar_used <= '0;
    else ar_used <= ar_used + 8'(ar_fire) - 8'(split_take && sel_done);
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

  // The split stage of the next cycle, for the write queue's registered
  // compare against the W line
  assign s1_next_mem  = split_take && (sel.resp == RESP_OKAY);
  assign s1_next_line = sel.line;

  // Request port, shared with merge reads. It is registered, because the
  // forward compare and the merge select would otherwise run on through the
  // map into the scheduler queue.
  assign s1_dram = s1_mem && !fwd_hit;
  assign merge_take = merge_valid && !s1_dram;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd       <= '0;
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
    end
  end

  // A merge that lost the port makes the splitter skip a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) merge_starve <= 1'b0;
    else merge_starve <= merge_valid && s1_dram;
  end

endmodule
