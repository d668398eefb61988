// Register writes that meet an interrupt, a counter step or a record in one cycle

// Cycles seen on the pins: AR handshakes, the rise of irq, the last access cycle of the
// watched APB write and the REFab commands
longint unsigned race_ar_cycle;
longint unsigned race_irq_rise;
longint unsigned race_write_end;
longint unsigned race_refab[$];
logic [11:0]     race_offset;
bit              race_irq_last;

always @(posedge clk) begin : race_monitor
  if (s_axi_arvalid && s_axi_arready) race_ar_cycle = cycle;
  if (irq && !race_irq_last && race_irq_rise == 0) race_irq_rise = cycle;
  race_irq_last = irq;
  if (psel && penable && pready && pwrite && paddr == race_offset) race_write_end = cycle;
  if (phy_cmd0_valid && phy_cmd0_cmd == CMD_REFAB) race_refab.push_back(cycle);
end

task automatic race_wait_until(longint unsigned at);
  while (cycle < at) begin
    @(posedge clk);
    #1;
  end
endtask

// One DECERR read, and a write to offset launched in the cycle skew after it. A skew below
// zero launches the write first. Returns the last access cycle of the write and the first
// cycle in which irq is high.
task automatic race_trial(logic [11:0] offset, logic [31:0] data, int skew,
                          logic [AXI_ADDR_W-1:0] addr, output longint unsigned write_end,
                          output longint unsigned irq_rise);
  longint unsigned base;
  @(posedge clk);
  #1;
  base = cycle + 24;
  race_offset = offset;
  race_irq_rise = 0;
  race_write_end = 0;
  fork
    begin
      race_wait_until(base);
      u_axi.read(8'h06, addr);
    end
    begin
      race_wait_until(longint'(base) + skew);
      reg_write(offset, data);
    end
  join
  wait_quiet();
  wait_cycles(8);
  write_end = race_write_end;
  irq_rise  = race_irq_rise;
  if (write_end == 0) fail($sformatf("write to 0x%03h not seen on the APB pins", offset));
  if (irq_rise == 0) fail("DECERR read raised no irq");
endtask

task automatic test_regs_race();
  record_t         records[$];
  logic     [31:0] value;
  longint unsigned write_end;
  longint unsigned irq_rise;
  longint unsigned calibrate;
  logic [AXI_ADDR_W-1:0] decerr = 40'h08_0000_0000;
  int unsigned     serial = 0;
  int              lag;
  bit              seen_close[int];
  int unsigned     drops;

  start();
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_AXI_DECERR);
  clear_interrupts();
  pop_records(records);

  // The DECERR event's lag from the AR handshake, with no write in the way
  race_trial(REG_INT_ENABLE, 32'h1 << IRQ_AXI_DECERR, 200, decerr, write_end, irq_rise);
  calibrate = irq_rise - race_ar_cycle;
  clear_interrupts();
  pop_records(records);

  // W1C of INT_STATUS: the write clears a bit set by cycle W, and an event in W sets it again
  seen_close.delete();
  for (int skew = int'(calibrate) - 6; skew <= int'(calibrate) + 3; skew++) begin
    race_trial(REG_INT_STATUS, 32'h1 << IRQ_AXI_DECERR, skew, decerr + 40'(64 * serial++),
               write_end, irq_rise);
    lag = int'(irq_rise) - int'(write_end);
    seen_close[lag] = 1;
    reg_read(REG_INT_STATUS, value);
    if (value[IRQ_AXI_DECERR] !== (lag >= 1))
      fail($sformatf(
           "W1C ending in cycle %0d, irq from cycle %0d: IRQ_AXI_DECERR reads %0b, expected %0b",
           write_end, irq_rise, value[IRQ_AXI_DECERR], lag >= 1));
    clear_interrupts();
  end
  if (!seen_close.exists(0) || !seen_close.exists(1))
    fail("W1C sweep missed the write ending in the event's cycle or the one after");
  pop_records(records);

  // CNT_CLEAR against CNT_AXI_ERR, which restarts from the events of cycle W + 1
  seen_close.delete();
  for (int skew = int'(calibrate) - 7; skew <= int'(calibrate) + 2; skew++) begin
    race_trial(REG_CNT_CLEAR, 32'h0, skew, decerr + 40'(64 * serial++), write_end, irq_rise);
    lag = int'(irq_rise) - int'(write_end);
    seen_close[lag] = 1;
    reg_read(REG_CNT_AXI_ERR, value);
    if (value[15:0] !== 16'(lag >= 2))
      fail($sformatf(
           "CNT_CLEAR ending in cycle %0d, event in cycle %0d: CNT_AXI_ERR reads %0d, expected %0d",
           write_end, irq_rise - 1, value[15:0], lag >= 2));
    clear_interrupts();
  end
  if (!seen_close.exists(1) || !seen_close.exists(2))
    fail("CNT_CLEAR sweep missed the count step in cycle W or W + 1");
  pop_records(records);

  // CNT_CLEAR against CNT_REFAB, where the clear of cycle W + 1 wins. REFabs of an idle
  // controller come at one offset from each tick, so the next pair is one interval on.
  race_refab.delete();
  wait_cycles(2 * timing_active.refi / 4 + 400);
  seen_close.delete();
  for (int skew = -4; skew <= 2; skew++) begin
    longint unsigned next;
    int unsigned     expected = 0;
    if (race_refab.size() == 0) fail("no REFab seen in two refresh intervals");
    next = race_refab[race_refab.size() - 1] + timing_active.refi / 4;
    race_refab.delete();
    race_wait_until(next - 300);
    race_offset = REG_CNT_CLEAR;
    race_write_end = 0;
    race_wait_until(longint'(next) + skew - 2);
    reg_write(REG_CNT_CLEAR, 32'h0);
    wait_cycles(40);
    reg_read(REG_CNT_REFAB, value);
    if (race_refab.size() == 0) fail("no REFab seen after the CNT_CLEAR write");
    foreach (race_refab[i]) begin
      if (race_refab[i] >= race_write_end + 2) expected++;
      seen_close[int'(race_refab[i]) - int'(race_write_end)] = 1;
    end
    if (value[15:0] !== 16'(expected))
      fail($sformatf(
           "CNT_CLEAR ending in cycle %0d, REFab in cycles %p: CNT_REFAB reads %0d, expected %0d",
           race_write_end, race_refab, value[15:0], expected));
    wait_cycles(200);
  end
  if (!seen_close.exists(1)) fail("CNT_CLEAR sweep missed a REFab in cycle W + 1");

  // REC_POP on a full FIFO: a record in cycle W + 1 finds no room and is dropped
  seen_close.delete();
  for (int skew = int'(calibrate) - 7; skew <= int'(calibrate) + 2; skew++) begin
    logic [AXI_ADDR_W-1:0] last = decerr + 40'(64 * (serial + 16));
    logic [31:0]           status_full;
    bit                    dropped;
    pop_records(records);
    for (int unsigned i = 0; i < 16; i++) begin
      u_axi.read(8'h06, decerr + 40'(64 * serial++));
      wait_quiet();
    end
    wait_cycles(8);
    reg_read(REG_REC_STATUS, status_full);
    if (!status_full[0] || status_full[1]) fail($sformatf("REC_STATUS 0x%08h with 16 records", status_full));
    clear_interrupts();
    race_trial(REG_REC_POP, 32'h0, skew, last, write_end, irq_rise);
    serial++;
    lag = int'(irq_rise) - int'(write_end);
    seen_close[lag] = 1;
    // A drop before the pop's own cycle sets OVERFLOW, which the pop then clears
    dropped = lag <= 2;
    reg_read(REG_REC_STATUS, value);
    drops = value[31:16] - status_full[31:16];
    if (value[1] !== (lag == 2) || drops != int'(dropped))
      fail($sformatf(
           "REC_POP ending in cycle %0d, record in cycle %0d: OVERFLOW %0b and %0d drops, expected %0b and %0d",
           write_end, irq_rise - 1, value[1], drops, lag == 2, dropped));
    reg_read(REG_INT_STATUS, value);
    if (value[IRQ_REC_OVERFLOW] !== dropped)
      fail($sformatf("REC_POP race: IRQ_REC_OVERFLOW reads %0b, expected %0b",
                     value[IRQ_REC_OVERFLOW], dropped));
    pop_records(records);
    if (records.size() != (dropped ? 15 : 16))
      fail($sformatf("REC_POP race: %0d records left, expected %0d", records.size(),
                     dropped ? 15 : 16));
    if (!dropped && records[records.size() - 1].addr != last)
      fail($sformatf("REC_POP race: last record at 0x%010h, expected 0x%010h",
                     records[records.size() - 1].addr, last));
  end
  if (!seen_close.exists(2) || !seen_close.exists(3))
    fail("REC_POP sweep missed the record in cycle W + 1 or W + 2");

  pass();
endtask
