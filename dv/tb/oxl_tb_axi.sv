// AXI4 master with request queues and random valid and ready timing
module oxl_tb_axi
  import oxl_pkg::*;
  import oxl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,
    output logic [           3:0] awqos,
    output logic                  awvalid,
    input  logic                  awready,

    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,

    input  logic [AXI_ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,

    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arlock,
    output logic [           3:0] arcache,
    output logic [           2:0] arprot,
    output logic [           3:0] arqos,
    output logic                  arvalid,
    input  logic                  arready,

    input  logic [  AXI_ID_W-1:0] rid,
    input  logic [AXI_DATA_W-1:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rlast,
    input  logic                  rvalid,
    output logic                  rready
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
  } addr_req_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic last;
    int unsigned serial;
  } w_beat_t;

  addr_req_t   aw_queue           [$];
  addr_req_t   ar_queue           [$];
  w_beat_t     w_queue            [$];
  int unsigned aw_serial;
  int unsigned aw_sent;

  // Timing knobs, in percent per cycle
  int unsigned ar_valid_pct = 100;
  int unsigned aw_valid_pct = 100;
  int unsigned w_valid_pct = 100;
  int unsigned r_ready_pct = 100;
  int unsigned b_ready_pct = 100;

  // Early write data: W beats of a burst may be presented before its AW. The AW then waits
  // until the previous burst's last W beat is accepted and for 1 to aw_hold_max cycles more,
  // so that its own W beats are on the channel first.
  bit          w_early = 0;
  int unsigned aw_hold_max = 0;
  int unsigned aw_hold = 0;
  int unsigned w_bursts_done = 0;

  task automatic read(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len = 0,
                      logic [1:0] burst = BURST_INCR, logic [2:0] size = SIZE_LINE,
                      logic lock = 1'b0);
    ar_queue.push_back('{id, addr, len, size, burst, lock});
  endtask

  task automatic write(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                       logic [1:0] burst, ref data_t data[$], ref strb_t strb[$],
                       input logic [2:0] size = SIZE_LINE, input logic lock = 1'b0);
    aw_queue.push_back('{id, addr, len, size, burst, lock});
    for (int unsigned n = 0; n <= len; n++)
      w_queue.push_back('{data[n], strb[n], n == int'(len), aw_serial});
    aw_serial++;
  endtask

  // Single-line write
  task automatic write_line(logic [AXI_ID_W-1:0] id, line_t line, data_t data,
                            strb_t strb = STRB_FULL, logic lock = 1'b0);
    data_t data_list[$];
    strb_t strb_list[$];
    data_list.push_back(data);
    strb_list.push_back(strb);
    write(id, line_addr(line), 8'd0, BURST_INCR, data_list, strb_list, SIZE_LINE, lock);
  endtask

  function automatic bit idle();
    return aw_queue.size() == 0 && ar_queue.size() == 0 && w_queue.size() == 0 && !awvalid &&
        !arvalid && !wvalid;
  endfunction

  function automatic int unsigned ar_backlog();
    return ar_queue.size() + int'(arvalid);
  endfunction

  function automatic int unsigned aw_backlog();
    return aw_queue.size() + int'(awvalid);
  endfunction

  // Drop every request not yet handed over, for a controller reset
  function automatic void flush();
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    aw_serial = 0;
    aw_sent = 0;
    aw_hold = 0;
    w_bursts_done = 0;
  endfunction

  assign awcache = 4'd0;
  assign awprot  = 3'd0;
  assign awqos   = 4'd0;
  assign arcache = 4'd0;
  assign arprot  = 3'd0;
  assign arqos   = 4'd0;

  // Write address
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_sent++;
        if (aw_hold_max != 0) aw_hold = 1 + rand_below(aw_hold_max);
      end
      if (!awvalid || awready) begin
        if (aw_hold != 0 && (!w_early || w_bursts_done >= aw_sent)) aw_hold--;
        if (aw_queue.size() != 0 && aw_hold == 0 && (!w_early || w_bursts_done >= aw_sent) &&
            rand_pct(
                aw_valid_pct
            )) begin
          addr_req_t request;
          request = aw_queue.pop_front();
          awid <= request.id;
          awaddr <= request.addr;
          awlen <= request.len;
          awsize <= request.size;
          awburst <= request.burst;
          awlock <= request.lock;
          awvalid <= 1'b1;
        end else begin
          awvalid <= 1'b0;
        end
      end
    end
  end

  // Write data, no earlier than the cycle after its burst's AW handshake, or with w_early no
  // earlier than the cycle after the previous burst's AW handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else if (!wvalid || wready) begin
      if (wvalid && wlast) w_bursts_done++;
      if (w_queue.size() != 0 && (w_queue[0].serial < aw_sent ||
                                  (w_early && w_queue[0].serial == aw_sent)) &&
          rand_pct(
              w_valid_pct
          )) begin
        w_beat_t beat;
        beat = w_queue.pop_front();
        wdata  <= beat.data;
        wstrb  <= beat.strb;
        wlast  <= beat.last;
        wvalid <= 1'b1;
      end else begin
        wvalid <= 1'b0;
      end
    end
  end

  // Read address
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (!arvalid || arready) begin
      if (ar_queue.size() != 0 && rand_pct(ar_valid_pct)) begin
        addr_req_t request;
        request = ar_queue.pop_front();
        arid <= request.id;
        araddr <= request.addr;
        arlen <= request.len;
        arsize <= request.size;
        arburst <= request.burst;
        arlock <= request.lock;
        arvalid <= 1'b1;
      end else begin
        arvalid <= 1'b0;
      end
    end
  end

  // Response backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      rready <= rand_pct(r_ready_pct);
      bready <= rand_pct(b_ready_pct);
    end
  end

endmodule
