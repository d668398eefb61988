// CNT_CLEAR against a record drop and a saturation post in one cycle

localparam int unsigned CLEAR_RACE_RANK = 1;
localparam int unsigned CLEAR_RACE_BANK = 9;
localparam int unsigned CLEAR_RACE_ROW = 20_000;
localparam int unsigned CLEAR_RACE_POST_LEVEL = 2;
localparam int unsigned CLEAR_RACE_FILL_ROWS = 17;
localparam int unsigned CLEAR_RACE_RETRIES = 8;

// A post keeps its bank from the next ACT until its DRFM and tDRFM (144 cycles at the default
// set) are over, so a trial started earlier finds its ACT late by a varying amount. Each trial
// therefore waits for the DRFM of the post before it and this many cycles more.
localparam int unsigned CLEAR_RACE_DRFM_SETTLE = 200;

longint unsigned clear_race_drfm_cycle = 0;

always @(posedge clk) begin : clear_race_monitor
  if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_DRFM &&
      phy_cmd0_rank == RANK_W'(CLEAR_RACE_RANK) && phy_cmd0_bank == BANK_W'(CLEAR_RACE_BANK))
    clear_race_drfm_cycle = cycle;
end

// Wait for the DRFM of a post seen with irq rising in cycle rise, and for its tDRFM
task automatic clear_race_settle(longint unsigned rise);
  longint unsigned deadline = cycle + 5000;
  while (clear_race_drfm_cycle < rise && cycle < deadline) @(posedge clk);
  if (clear_race_drfm_cycle < rise) begin
    fail($sformatf("saturation post with irq from cycle %0d gave no DRFM of its bank", rise));
    return;
  end
  race_wait_until(clear_race_drfm_cycle + CLEAR_RACE_DRFM_SETTLE);
endtask

// One read of addr and a CNT_CLEAR write launched skew cycles after it. Returns the last access
// cycle of the write and the first cycle in which irq is high.
task automatic clear_race_trial(int skew, logic [AXI_ADDR_W-1:0] addr, string what,
                                output longint unsigned write_end,
                                output longint unsigned irq_rise);
  longint unsigned base;
  @(posedge clk);
  #1;
  base = cycle + 24;
  race_offset = REG_CNT_CLEAR;
  race_irq_rise = 0;
  race_write_end = 0;
  fork
    begin
      race_wait_until(base);
      u_axi.read(8'h06, addr);
    end
    begin
      race_wait_until(longint'(base) + skew);
      reg_write(REG_CNT_CLEAR, 32'h0);
    end
  join
  wait_quiet();
  wait_cycles(8);
  write_end = race_write_end;
  irq_rise  = race_irq_rise;
  if (write_end == 0) fail("CNT_CLEAR write not seen on the APB pins");
  if (irq_rise == 0) fail($sformatf("%s raised no irq", what));
endtask

// One saturation post against a CNT_CLEAR launched skew cycles after its read. The post is in
// the cycle before irq rises, so lag 2 puts it in cycle W + 1, where it counts.
task automatic clear_race_saturation(int skew, ref int unsigned row, output int lag);
  longint unsigned write_end;
  longint unsigned irq_rise;
  logic     [31:0] value;
  clear_race_trial(skew, line_addr(make_line(CLEAR_RACE_RANK, CLEAR_RACE_BANK, row++, 0)),
                   "saturation post", write_end, irq_rise);
  lag = int'(irq_rise) - int'(write_end);
  $display("[%0d] CNT_CLEAR ending in cycle %0d, saturation post in cycle %0d (post - W = %0d)",
           cycle, write_end, irq_rise - 1, lag - 1);
  reg_read(REG_CNT_FRT_SAT, value);
  if (value[15:0] !== 16'(lag >= 2))
    fail($sformatf(
         "CNT_CLEAR ending in cycle %0d, saturation post in cycle %0d: CNT_FRT_SAT reads %0d, expected %0d",
         write_end, irq_rise - 1, value[15:0], lag >= 2));
  reg_read(REG_STATUS, value);
  if (value[STATUS_FRT_SATURATED] !== (lag >= 2))
    fail($sformatf(
         "CNT_CLEAR ending in cycle %0d, saturation post in cycle %0d: STATUS.FRT_SATURATED reads %0b, expected %0b",
         write_end, irq_rise - 1, value[STATUS_FRT_SATURATED], lag >= 2));
  clear_interrupts();
  if (irq_rise != 0) clear_race_settle(irq_rise);
endtask

task automatic test_cnt_clear_race();
  record_t         records[$];
  logic     [31:0] value;
  logic     [31:0] ctrl;
  longint unsigned write_end;
  longint unsigned irq_rise;
  int              calibrate;
  logic [AXI_ADDR_W-1:0] decerr = 40'h08_0000_0000;
  int unsigned     serial = 0;
  int unsigned     row = CLEAR_RACE_ROW;
  int              lag;
  int              last_skew;
  int              last_lag;
  bit              seen_close[int];

  start();

  // Record drops. The 17th DECERR record finds the FIFO full, and only IRQ_REC_OVERFLOW is
  // enabled, so irq rises in the cycle after the drop.
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_REC_OVERFLOW);
  clear_interrupts();
  pop_records(records);
  for (int unsigned i = 0; i < 16; i++) begin
    u_axi.read(8'h06, decerr + 40'(64 * serial++));
    wait_quiet();
  end
  wait_cycles(8);
  clear_interrupts();
  race_irq_rise = 0;
  u_axi.read(8'h06, decerr + 40'(64 * serial++));
  wait_quiet();
  wait_cycles(8);
  reg_read(REG_INT_STATUS, value);
  if (!value[IRQ_REC_OVERFLOW] || race_irq_rise == 0)
    fail("17th DECERR record with a full FIFO set no IRQ_REC_OVERFLOW");
  calibrate = int'(race_irq_rise) - int'(race_ar_cycle);

  seen_close.delete();
  for (int skew = calibrate - 7; skew <= calibrate + 2; skew++) begin
    int unsigned drops;
    pop_records(records);
    for (int unsigned i = 0; i < 16; i++) begin
      u_axi.read(8'h06, decerr + 40'(64 * serial++));
      wait_quiet();
    end
    wait_cycles(8);
    clear_interrupts();
    clear_race_trial(skew, decerr + 40'(64 * serial++), "17th DECERR record", write_end,
                     irq_rise);
    lag = int'(irq_rise) - int'(write_end);
    seen_close[lag] = 1;
    reg_field(REG_REC_STATUS, 16, 16, drops);
    if (drops != int'(lag >= 1))
      fail($sformatf(
           "CNT_CLEAR ending in cycle %0d, record drop in cycle %0d: DROP_COUNT reads %0d, expected %0d",
           write_end, irq_rise - 1, drops, lag >= 1));
    reg_read(REG_CNT_AXI_ERR, value);
    if (value[15:0] !== 16'(lag >= 2))
      fail($sformatf(
           "CNT_CLEAR ending in cycle %0d, DECERR in cycle %0d: CNT_AXI_ERR reads %0d, expected %0d",
           write_end, irq_rise - 1, value[15:0], lag >= 2));
  end
  if (!seen_close.exists(0) || !seen_close.exists(1))
    fail("CNT_CLEAR sweep missed the record drop in cycle W - 1 or W");
  pop_records(records);
  clear_interrupts();

  // Saturation posts at post level 2. Seventeen new rows of one bank fill its 16 entries and
  // bring the spillover count to 1, and from then on every new row posts. The sampler is off so
  // that every post comes from the table.
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.SAMPLER_ENABLE clear");
  reg_write(REG_POST_LEVEL, CLEAR_RACE_POST_LEVEL);
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_FRT_SAT);
  for (int unsigned i = 0; i < CLEAR_RACE_FILL_ROWS; i++) begin
    read_line(8'h06, make_line(CLEAR_RACE_RANK, CLEAR_RACE_BANK, row++, 0));
    wait_quiet();
  end
  wait_cycles(16);
  reg_read(REG_INT_STATUS, value);
  if (value[IRQ_FRT_SAT])
    fail($sformatf("IRQ_FRT_SAT set by the %0d rows that fill the table", CLEAR_RACE_FILL_ROWS));
  reg_write(REG_CNT_CLEAR, 32'h0);

  race_irq_rise = 0;
  read_line(8'h06, make_line(CLEAR_RACE_RANK, CLEAR_RACE_BANK, row++, 0));
  wait_quiet();
  wait_cycles(16);
  reg_read(REG_INT_STATUS, value);
  if (!value[IRQ_FRT_SAT] || race_irq_rise == 0)
    fail($sformatf("ACT of a new row with the spillover count at %0d set no IRQ_FRT_SAT",
                   CLEAR_RACE_POST_LEVEL - 1));
  calibrate = int'(race_irq_rise) - int'(race_ar_cycle);
  clear_interrupts();
  clear_race_settle(race_irq_rise);

  // Sweep around the calibration, then aim at whichever of W and W + 1 is still missing from
  // the lag that the last trial showed
  seen_close.delete();
  for (int skew = calibrate - 7; skew <= calibrate + 2 && !verdict_given; skew++) begin
    clear_race_saturation(skew, row, lag);
    seen_close[lag] = 1;
    last_skew = skew;
    last_lag  = lag;
  end
  for (int attempt = 0; attempt < CLEAR_RACE_RETRIES && !verdict_given &&
       !(seen_close.exists(1) && seen_close.exists(2)); attempt++) begin
    int target = seen_close.exists(2) ? 1 : 2;
    last_skew = last_skew + last_lag - target;
    clear_race_saturation(last_skew, row, last_lag);
    seen_close[last_lag] = 1;
  end
  begin
    string lags = "";
    foreach (seen_close[l]) lags = {lags, $sformatf(" %0d", l - 1)};
    $display("RESULT %s: saturation post cycle less W in the trials:%s", test_name, lags);
  end
  if (!seen_close.exists(1) || !seen_close.exists(2))
    fail("CNT_CLEAR sweep missed the saturation post in cycle W or W + 1");

  pass();
endtask
