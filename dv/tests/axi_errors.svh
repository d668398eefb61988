// Request errors: responses, no memory access, records, counters and irq
typedef struct {
  bit          write;
  logic [39:0] addr;
  logic [7:0]  len;
  logic [2:0]  size;
  logic [1:0]  burst;
  int unsigned kind;
} bad_request_t;

task automatic send_bad_request(bad_request_t request);
  data_t data_list[$];
  strb_t strb_list[$];
  if (request.write) begin
    for (int unsigned n = 0; n <= request.len; n++) begin
      data_list.push_back(random_data());
      strb_list.push_back(STRB_FULL);
    end
    u_axi.write(8'h0E, request.addr, request.len, request.burst, data_list, strb_list,
                request.size);
  end else begin
    u_axi.read(8'h0E, request.addr, request.len, request.burst, request.size);
  end
endtask

task automatic test_axi_errors();
  bad_request_t        bad                             [$];
  record_t             records                         [$];
  line_t               target = make_line(0, 3, 77, 0);
  logic         [39:0] page = line_addr(target);
  int unsigned         rd_before;
  int unsigned         wr_before;
  int unsigned         errors_seen;
  logic         [31:0] value;

  start();

  // Known data around the page the bad requests point at
  for (int unsigned i = 0; i < 64; i += 4) write_line(8'h01, target + line_t'(i), random_data());
  write_line(8'h01, target + line_t'(63), random_data());
  wait_host_idle();
  rd_before = u_dram.cnt_rd;
  wr_before = u_dram.cnt_wr;

  bad.push_back('{0, page, 8'd3, SIZE_LINE, BURST_FIXED, EV_AXI_SLVERR});
  bad.push_back('{1, page, 8'd1, SIZE_LINE, BURST_FIXED, EV_AXI_SLVERR});
  bad.push_back('{0, page + 40'h40, 8'd0, 3'd5, BURST_INCR, EV_AXI_SLVERR});
  bad.push_back('{1, page + 40'h80, 8'd2, 3'd2, BURST_INCR, EV_AXI_SLVERR});
  bad.push_back('{0, page + 40'hF00, 8'd7, SIZE_LINE, BURST_INCR, EV_AXI_SLVERR});
  bad.push_back('{1, page + 40'hFC0, 8'd1, SIZE_LINE, BURST_INCR, EV_AXI_SLVERR});
  bad.push_back('{0, 40'h08_0000_0000, 8'd0, SIZE_LINE, BURST_INCR, EV_AXI_DECERR});
  bad.push_back('{1, 40'hFF_FFFF_F000, 8'd3, SIZE_LINE, BURST_INCR, EV_AXI_DECERR});
  bad.push_back('{0, 40'h10_0000_0000, 8'd0, SIZE_LINE, BURST_FIXED, EV_AXI_SLVERR});
  bad.push_back('{1, 40'h80_0000_0040, 8'd1, 3'd4, BURST_WRAP, EV_AXI_SLVERR});

  // One at a time, so that the record order is known
  foreach (bad[i]) begin
    send_bad_request(bad[i]);
    wait_quiet();
  end
  wait_host_idle();
  if (u_dram.cnt_rd != rd_before || u_dram.cnt_wr != wr_before)
    fail($sformatf(
         "request errors reached the DRAM: %0d RD and %0d WR",
         u_dram.cnt_rd - rd_before,
         u_dram.cnt_wr - wr_before
         ));
  expect_interrupt(IRQ_AXI_SLVERR, "SLVERR bursts");
  expect_interrupt(IRQ_AXI_DECERR, "DECERR bursts");
  reg_expect(REG_CNT_AXI_ERR, bad.size(), 32'h0000_FFFF, "CNT_AXI_ERR");

  pop_records(records);
  if (records.size() != bad.size())
    fail($sformatf("%0d error records for %0d bad bursts", records.size(), bad.size()));
  foreach (bad[i])
    if (records[i].kind != bad[i].kind || records[i].addr != bad[i].addr)
      fail($sformatf(
           "record %0d: kind %0d address 0x%010h, expected kind %0d address 0x%010h",
           i,
           records[i].kind,
           records[i].addr,
           bad[i].kind,
           bad[i].addr
           ));

  // Per-ID order around an error burst, and an error write among good ones
  read_line(8'h21, target);
  u_axi.read(8'h21, page, 8'd1, BURST_FIXED);
  read_line(8'h21, target + line_t'(4));
  write_line(8'h22, target + line_t'(8), random_data());
  send_bad_request('{1, page + 40'hFC0, 8'd3, SIZE_LINE, BURST_INCR, EV_AXI_SLVERR});
  write_line(8'h23, target + line_t'(12), random_data());
  wait_quiet();
  for (int unsigned i = 0; i < 64; i += 4) read_line(8'h24, target + line_t'(i));
  read_line(8'h24, target + line_t'(63));
  wait_quiet();

  // Record FIFO overflow
  clear_interrupts();
  pop_records(records);
  for (int unsigned i = 0; i < 18; i++) begin
    u_axi.read(8'h30, page + 40'(64 * i), 8'd0, BURST_FIXED);
    wait_quiet();
  end
  wait_cycles(10);
  reg_read(REG_REC_STATUS, value);
  if (!value[0] || !value[1] || value[31:16] != 16'd2)
    fail($sformatf(
         "REC_STATUS 0x%08h after 18 records into 16 entries, expected VALID, OVERFLOW and DROP_COUNT 2",
         value
         ));
  reg_expect(REG_STATUS, 32'h1 << STATUS_REC_OVERFLOW, 32'h1 << STATUS_REC_OVERFLOW,
             "STATUS.REC_OVERFLOW");
  expect_interrupt(IRQ_REC_OVERFLOW, "record overflow");
  pop_records(records);
  if (records.size() != 16)
    fail($sformatf("%0d records after overflow, expected 16", records.size()));
  foreach (records[i])
    if (records[i].addr != page + 40'(64 * i))
      fail($sformatf("record %0d after overflow has address 0x%010h", i, records[i].addr));
  reg_expect(REG_REC_STATUS, 32'h0, 32'h3, "REC_STATUS after popping every record");

  // Interrupt enable gates irq, not the status bit
  clear_interrupts();
  if (irq !== 1'b0) fail("irq stays high after INT_STATUS was cleared");
  reg_write(REG_INT_ENABLE, 32'h1FFF & ~(32'h1 << IRQ_AXI_SLVERR));
  u_axi.read(8'h31, page, 8'd0, BURST_FIXED);
  wait_quiet();
  wait_cycles(4);
  reg_expect(REG_INT_STATUS, 32'h1 << IRQ_AXI_SLVERR, 32'h1FFF, "INT_STATUS with the source masked");
  if (irq !== 1'b0) fail("irq high for a disabled source");
  reg_write(REG_INT_ENABLE, 32'h1FFF);
  wait_cycles(2);
  if (irq !== 1'b1) fail("irq low after its source was enabled with the status bit set");
  clear_interrupts();
  if (irq !== 1'b0) fail("irq high after W1C");
  reg_field(REG_CNT_AXI_ERR, 0, 16, errors_seen);
  if (errors_seen != bad.size() + 1 + 1 + 18 + 1)
    fail($sformatf("CNT_AXI_ERR %0d, expected %0d", errors_seen, bad.size() + 21));
  pop_records(records);
endtask
