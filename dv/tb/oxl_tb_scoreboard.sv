// AXI monitor that orders requests into the reference model and checks every response
module oxl_tb_scoreboard
  import oxl_pkg::*;
  import oxl_tb_pkg::*;
  import oxl_ref_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,

    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,

    input logic [AXI_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,

    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  arready,

    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready
);

  oxl_ref_model                              model = new();
  int unsigned                               errors;
  string                                     first_error;
  bit                                        enable = 1;

  // Handshake log for directed checks
  longint unsigned                           last_ar_cycle;
  longint unsigned                           last_w_cycle;
  longint unsigned                           last_b_cycle;
  longint unsigned                           last_r_cycle;
  int unsigned                               ar_count;
  int unsigned                               w_count;
  int unsigned                               w_before_aw_cycles;

  // Longest ARVALID to ARREADY wait per requester, for directed checks
  longint unsigned                           ar_wait_max        [REQUESTERS];

  function automatic void clear_ar_waits();
    foreach (ar_wait_max[r]) ar_wait_max[r] = 0;
  endfunction

  // AR handshakes of one-line bursts, kept while ar_log is set
  typedef struct {
    line_t           line;
    logic [7:0]      id;
    longint unsigned cycle;
  } ar_entry_t;

  bit                                        ar_log = 0;
  ar_entry_t                                 ar_entries         [$];

  // W beat holds. A beat is held in every cycle it is presented with WREADY low, so its hold
  // is the accept cycle less the cycle it was first presented. The log is kept while
  // w_hold_log is set.
  typedef struct {
    int unsigned     index;
    line_t           line;
    longint unsigned present;
    longint unsigned accept;
  } w_hold_t;

  bit                                        w_hold_log = 0;
  w_hold_t                                   w_holds            [$];
  bit                                        w_presented;
  longint unsigned                           w_present_cycle;
  longint unsigned                           w_hold_max;

  function automatic void clear_w_holds();
    w_holds.delete();
    w_hold_max = 0;
  endfunction

  // Cycles the beat now on the channel has been held, 0 when none is presented
  function automatic longint unsigned w_hold_now();
    return w_presented ? cycle - w_present_cycle : 0;
  endfunction

  // Channel stability
  logic                                      r_stall;
  logic                                      b_stall;
  logic            [AXI_DATA_W+AXI_ID_W+2:0] r_held;
  logic            [           AXI_ID_W+1:0] b_held;
  logic                                      ar_waiting;
  longint unsigned                           ar_start;

  function automatic void report(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("[%0d] scoreboard: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    string text;
    if (!rst_n) begin
      w_presented = 0;
      r_stall <= 1'b0;
      b_stall <= 1'b0;
      ar_waiting <= 1'b0;
    end else if (enable) begin
      // Responses must hold while stalled
      if (r_stall && (!rvalid || r_held != {rid, rdata, rresp, rlast}))
        report("R channel changed while RVALID was stalled");
      if (b_stall && (!bvalid || b_held != {bid, bresp}))
        report("B channel changed while BVALID was stalled");
      r_stall <= rvalid && !rready;
      r_held  <= {rid, rdata, rresp, rlast};
      b_stall <= bvalid && !bready;
      b_held  <= {bid, bresp};
      if ($isunknown(
              rvalid
          ) || $isunknown(
              bvalid
          ) || $isunknown(
              arready
          ) || $isunknown(
              awready
          ) || $isunknown(
              wready
          ))
        report("X on an AXI valid or ready output");

      // ARVALID start for latency
      if (arvalid && !ar_waiting) ar_start = cycle;
      ar_waiting <= arvalid && !arready;

      // Responses
      if (rvalid && rready) begin
        if ($isunknown({rid, rresp, rlast})) report("X on RID, RRESP or RLAST");
        else begin
          text = model.r_beat(cycle, rid, rdata, rresp, rlast);
          if (text != "") report(text);
        end
        last_r_cycle = cycle;
      end
      if (bvalid && bready) begin
        if ($isunknown({bid, bresp})) report("X on BID or BRESP");
        else begin
          text = model.b_resp(cycle, bid, bresp);
          if (text != "") report(text);
        end
        last_b_cycle = cycle;
      end

      // Requests. A read is ordered before its R beat, so a write in the cycle of that beat
      // is not one of its outcomes and responses are checked first.
      if (arvalid && arready) begin
        model.ar_accept(cycle, ar_start, arid, araddr, arlen, arsize, arburst);
        if (cycle - ar_start > ar_wait_max[model.requester(arid)])
          ar_wait_max[model.requester(arid)] = cycle - ar_start;
        if (ar_log && arlen == 0) ar_entries.push_back('{araddr[34:6], arid, cycle});
        last_ar_cycle = cycle;
        ar_count++;
      end
      if (awvalid && awready) begin
        model.aw_accept(cycle, awid, awaddr, awlen, awsize, awburst);
        text = model.replay_early(cycle);
        if (text != "") report(text);
      end
      if (wvalid && model.w_pending.size() == 0) w_before_aw_cycles++;
      if (wvalid && !w_presented) begin
        w_presented = 1;
        w_present_cycle = cycle;
      end
      if (wvalid && wready) begin
        if (w_hold_log) w_holds.push_back('{w_count, model.next_w_line(), w_present_cycle, cycle});
        if (cycle - w_present_cycle > w_hold_max) w_hold_max = cycle - w_present_cycle;
        w_presented = 0;
        text = model.w_accept(cycle, wdata, wstrb, wlast);
        if (text != "") report(text);
        last_w_cycle = cycle;
        w_count++;
      end

    end
  end

endmodule
