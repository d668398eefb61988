// Write address ring, W beat walk and write responses
//
// Every accepted AW burst takes an entry of the ring that it keeps until its
// B response is sent, so responses leave in AW order. W beats walk the ring in
// the same order and hand the write queue the line of each beat. An entry
// answers once all its beats are in the write queue and every partial line it
// wrote into has resolved its merge read. The ring has one entry per
// write-queue slot, so a full write queue of single-line partial writes still
// leaves AWREADY high until the last of them.
module oxl_host_aw
  import oxl_pkg::*;
#(
    parameter int unsigned WQ_DEPTH_P = WQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,

    input  logic wvalid,
    output logic wready,

    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,

    input  logic        ev_room,
    output logic        ev_valid,
    output err_record_t ev_rec,

    input  logic                   w_hold,
    output logic                   w_request,
    output logic                   w_fire,
    output logic [LINE_ADDR_W-1:0] w_line,
    output logic [LINE_ADDR_W-1:0] w_line_next,
    output logic [   AXI_ID_W-1:0] w_id,

    input logic                  pend_set,
    input logic [WQ_DEPTH_P-1:0] pend_mask,
    input logic [WQ_DEPTH_P-1:0] resolve,
    input logic [WQ_DEPTH_P-1:0] resolve_err,

    output logic idle
);

  localparam int unsigned AW_DEPTH = WQ_DEPTH_P;
  localparam int unsigned AW_PTR_W = $clog2(AW_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [7:0]             len;
    logic [5:0]             wrap_mask;
    logic [1:0]             resp;
  } aw_entry_t;

  // The write-queue depth need not be a power of two
  function automatic logic [AW_PTR_W-1:0] ring_next(input logic [AW_PTR_W-1:0] ptr);
    return (ptr == AW_PTR_W'(AW_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  aw_entry_t                                   entry         [AW_DEPTH];
  logic      [   AW_DEPTH-1:0]                 entry_valid;
  logic      [   AW_DEPTH-1:0]                 entry_wdone;
  logic      [   AW_DEPTH-1:0]                 entry_err;
  logic      [   AW_DEPTH-1:0][WQ_DEPTH_P-1:0] entry_pend;

  logic      [   AW_PTR_W-1:0]                 aw_ptr;
  logic      [   AW_PTR_W-1:0]                 w_ptr;
  logic      [   AW_PTR_W-1:0]                 b_ptr;
  logic      [     AW_PTR_W:0]                 aw_count;

  logic      [            1:0]                 aw_resp;
  logic      [LINE_ADDR_W-1:0]                 aw_line;
  logic      [            5:0]                 aw_wrap_mask;
  logic                                        aw_fire;

  aw_entry_t                                   aw_new;
  aw_entry_t                                   w_entry;
  aw_entry_t                                   w_entry_next;
  logic      [            7:0]                 w_beat;
  logic      [            5:0]                 w_low_next;
  logic                                        w_active;
  logic                                        w_active_next;
  logic      [   AW_PTR_W-1:0]                 w_ptr_step;
  logic      [   AW_DEPTH-1:0]                 pend_any;
  logic                                        w_err;
  logic                                        w_beat_fire;
  logic                                        w_last;

  logic                                        b_done;
  logic                                        b_load;

  // AW accept
  oxl_host_axchk u_awchk (
      .addr     (awaddr),
      .len      (awlen),
      .size     (awsize),
      .burst    (awburst),
      .resp     (aw_resp),
      .line     (aw_line),
      .wrap_mask(aw_wrap_mask)
  );

  assign awready  = (aw_count != (AW_PTR_W + 1)'(AW_DEPTH)) && ev_room;
  assign aw_fire  = awvalid && awready;

  assign ev_valid = aw_fire && (aw_resp != RESP_OKAY);
  always_comb begin
    ev_rec      = '0;
    ev_rec.kind = (aw_resp == RESP_DECERR) ? EV_AXI_DECERR : EV_AXI_SLVERR;
    ev_rec.addr = awaddr;
  end

  assign aw_new = '{
          id: awid,
          line: aw_line,
          len: awlen,
          wrap_mask: aw_wrap_mask,
          resp: aw_resp
      };

  // W beat walk. The entry at w_ptr is kept in a register of its own, with
  // the line of the current beat, so the write-queue compare starts at a flop
  // and not behind the ring read.
  assign w_err = (w_entry.resp != RESP_OKAY);
  assign w_line = w_entry.line;
  assign w_id = w_entry.id;
  assign w_last = (w_beat == w_entry.len);

  // Beats of a failed burst are taken and dropped without looking at holds
  assign wready = w_active && (w_err || !w_hold);
  assign w_request = wvalid && w_active && !w_err;
  assign w_fire = w_request && !w_hold;
  assign w_beat_fire = wvalid && wready;

  assign w_low_next = (w_line[5:0] & ~w_entry.wrap_mask) |
                      ((w_line[5:0] + 6'd1) & w_entry.wrap_mask);
  assign w_ptr_step = ring_next(w_ptr);
  assign w_line_next = w_entry_next.line;

  // the entry at the pointer of the next cycle, this cycle's AW included
  always_comb begin
    w_entry_next  = w_entry;
    w_active_next = w_active;
    if (w_beat_fire && w_last) begin
      w_entry_next  = entry[w_ptr_step];
      w_active_next = entry_valid[w_ptr_step] && !entry_wdone[w_ptr_step];
      if (aw_fire && (aw_ptr == w_ptr_step)) begin
        w_entry_next  = aw_new;
        w_active_next = 1'b1;
      end
    end else if (w_beat_fire) begin
      w_entry_next.line = {w_line[LINE_ADDR_W-1:6], w_low_next};
    end else if (!w_active && aw_fire && (aw_ptr == w_ptr)) begin
      w_entry_next  = aw_new;
      w_active_next = 1'b1;
    end
  end

  // B response
  always_comb begin
    for (int e = 0; e < AW_DEPTH; e++) pend_any[e] = |entry_pend[e];
  end
  assign b_done = entry_valid[b_ptr] && entry_wdone[b_ptr] && !pend_any[b_ptr];
  assign b_load = b_done && (!bvalid || bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ptr      <= '0;
      w_ptr       <= '0;
      b_ptr       <= '0;
      aw_count    <= '0;
      w_beat      <= '0;
      w_active    <= 1'b0;
      w_entry     <= '0;
      entry_valid <= '0;
      entry_wdone <= '0;
      entry_err   <= '0;
      entry_pend  <= '0;
      bvalid      <= 1'b0;
      bid         <= '0;
      bresp       <= RESP_OKAY;
    end else begin
      // merge results, then this cycle's partial beat
      for (int e = 0; e < AW_DEPTH; e++) begin
        if (|(entry_pend[e] & resolve_err)) entry_err[e] <= 1'b1;
        entry_pend[e] <= entry_pend[e] & ~resolve;
      end
      if (pend_set) entry_pend[w_ptr] <= (entry_pend[w_ptr] & ~resolve) | pend_mask;

      w_active <= w_active_next;
      w_entry  <= w_entry_next;

      if (aw_fire) begin
        entry[aw_ptr] <= aw_new;
        entry_valid[aw_ptr] <= 1'b1;
        entry_wdone[aw_ptr] <= 1'b0;
        entry_err[aw_ptr] <= 1'b0;
        entry_pend[aw_ptr] <= '0;
        aw_ptr <= ring_next(aw_ptr);
      end

      if (w_beat_fire) begin
        if (w_last) begin
          w_beat             <= '0;
          entry_wdone[w_ptr] <= 1'b1;
          w_ptr              <= w_ptr_step;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end

      if (b_load) begin
        bvalid <= 1'b1;
        bid <= entry[b_ptr].id;
        bresp              <= (entry[b_ptr].resp != RESP_OKAY) ? entry[b_ptr].resp :
                              (entry_err[b_ptr] ? RESP_SLVERR : RESP_OKAY);
        entry_valid[b_ptr] <= 1'b0;
        b_ptr <= ring_next(b_ptr);
      end else if (bready) begin
        bvalid <= 1'b0;
      end

      aw_count <= aw_count + (AW_PTR_W + 1)'(aw_fire) - (AW_PTR_W + 1)'(b_load);
    end
  end

  assign idle = (aw_count == '0) && !bvalid;

endmodule
