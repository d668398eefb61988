// CNT_CLEAR against a drain start, and REC_POP against two records of one cycle

localparam int unsigned COUNT_RACE_SPREAD = 4;
localparam int unsigned COUNT_RACE_RETRIES = 8;

// WQ_HIGH 1, WQ_LOW 0 and the reset WR_AGE_LIMIT, so that one write starts a drain and the
// drain ends once its WR has issued
localparam logic [31:0] DRAIN_RACE_WM = (32'd512 << 16) | (32'd0 << 8) | 32'd1;
localparam int unsigned DRAIN_RACE_BANK = 3;
localparam int unsigned DRAIN_RACE_POLL_LIMIT = 400;
localparam int unsigned DRAIN_RACE_PHASES = 8;

// One lone write launched in cycle base, with STATUS read back to back from cycle base + phase
// until DRAIN_MODE reads 1. Returns the W handshake and the range of cycles, from the W
// handshake, in which DRAIN_MODE can have first read 1.
task automatic drain_race_poll(int unsigned row, int unsigned phase, output longint unsigned w,
                               output int low, output int high);
  longint unsigned base;
  longint unsigned last_zero = 0;
  longint unsigned first_one = 0;
  logic     [31:0] status;

  @(posedge clk);
  #1;
  base = cycle + 4;
  fork
    begin
      race_wait_until(base);
      write_line(8'h01, make_line(0, DRAIN_RACE_BANK, row, 0), random_data());
      wait_w_handshake(w);
    end
    begin
      race_wait_until(base + phase);
      while (first_one == 0 && cycle < base + DRAIN_RACE_POLL_LIMIT) begin
        reg_read(REG_STATUS, status);
        if (status[STATUS_DRAIN_MODE]) first_one = race_read_end;
        else last_zero = race_read_end;
      end
    end
  join
  wait_host_idle();
  if (first_one == 0) begin
    fail($sformatf("lone write at WQ_HIGH 1 gave no STATUS.DRAIN_MODE within %0d cycles",
                   DRAIN_RACE_POLL_LIMIT));
    return;
  end
  low  = last_zero == 0 ? int'(base) - int'(w) : int'(last_zero) + 1 - int'(w);
  high = int'(first_one) - int'(w);
endtask

// One lone write launched in cycle base and a CNT_CLEAR launched in cycle base + skew. The drain
// steps CNT_DRAIN in cycle w + rise - 1, where w is the W handshake. Returns that cycle less W.
task automatic drain_race_trial(int skew, int unsigned row, int rise, output int offset);
  longint unsigned base;
  longint unsigned w;
  longint unsigned clear_end;
  longint unsigned step;
  logic     [31:0] value;

  @(posedge clk);
  #1;
  base = cycle + 24;
  fork
    begin
      race_wait_until(base);
      write_line(8'h01, make_line(0, DRAIN_RACE_BANK, row, 0), random_data());
      wait_w_handshake(w);
    end
    begin
      race_wait_until(longint'(base) + skew);
      reg_write(REG_CNT_CLEAR, 32'h0);
      clear_end = race_clear_end;
    end
  join
  step = w + longint'(rise) - 1;
  race_wait_until(step + 2);
  offset = int'(step) - int'(clear_end);
  reg_read(REG_CNT_DRAIN, value);
  $display("[%0d] CNT_CLEAR ending in cycle %0d, drain step in cycle %0d (step - W = %0d): CNT_DRAIN %0d",
           cycle, clear_end, step, offset, value[15:0]);
  if (value[15:0] !== 16'(offset >= 1))
    fail($sformatf(
         "CNT_CLEAR ending in cycle %0d, drain start stepping in cycle %0d: CNT_DRAIN reads %0d, expected %0d",
         clear_end, step, value[15:0], offset >= 1));
  wait_host_idle();
endtask

task automatic test_drain_clear_race();
  int unsigned     row = 3000;
  longint unsigned w;
  longint unsigned launch;
  int              low = -1_000_000;
  int              high = 1_000_000;
  int              rise;
  int              clear_lag;
  int              center;
  int              offset;
  int              last_skew;
  int              last_offset;
  bit              seen_offset[int];

  start();
  reg_write(REG_SCHED_WM, DRAIN_RACE_WM);

  // Where DRAIN_MODE rises. A poll every four cycles gives a range, and polls at further phases
  // narrow it to one cycle as long as the lag is fixed.
  for (int unsigned phase = 0; phase < DRAIN_RACE_PHASES && !verdict_given && low < high;
       phase++) begin
    int trial_low;
    int trial_high;
    drain_race_poll(row++, phase, w, trial_low, trial_high);
    $display("[%0d] drain calibration, polls at phase %0d: DRAIN_MODE first reads 1 between W handshake + %0d and + %0d",
             cycle, phase, trial_low, trial_high);
    if (trial_low > low) low = trial_low;
    if (trial_high < high) high = trial_high;
  end
  if (verdict_given) return;
  if (low > high) begin
    fail($sformatf("drain start has no fixed lag from the W handshake (ranges meet in +%0d to +%0d)",
                   low, high));
    return;
  end
  if (low != high) begin
    fail($sformatf("STATUS polls leave the rise of DRAIN_MODE between W handshake + %0d and + %0d",
                   low, high));
    return;
  end
  rise = low;

  // The lag from a CNT_CLEAR launch to its last access cycle
  @(posedge clk);
  #1;
  launch = cycle;
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_lag = int'(race_clear_end) - int'(launch);

  // The first trial puts the step about on W. The sweep goes on from the lag each trial shows.
  @(posedge clk);
  #1;
  launch = cycle;
  write_line(8'h01, make_line(0, DRAIN_RACE_BANK, row++, 0), random_data());
  wait_w_handshake(w);
  wait_host_idle();
  center = int'(w) - int'(launch) + rise - 1 - clear_lag;
  for (int skew = center - int'(COUNT_RACE_SPREAD);
       skew <= center + int'(COUNT_RACE_SPREAD) && !verdict_given; skew++) begin
    drain_race_trial(skew, row++, rise, offset);
    seen_offset[offset] = 1;
    last_skew = skew;
    last_offset = offset;
  end
  for (int attempt = 0; attempt < COUNT_RACE_RETRIES && !verdict_given &&
       !(seen_offset.exists(0) && seen_offset.exists(1)); attempt++) begin
    int target = seen_offset.exists(0) ? 1 : 0;
    last_skew = last_skew + last_offset - target;
    drain_race_trial(last_skew, row++, rise, last_offset);
    seen_offset[last_offset] = 1;
  end
  begin
    string offsets = "";
    foreach (seen_offset[o]) offsets = {offsets, $sformatf(" %0d", o)};
    $display("RESULT %s: DRAIN_MODE from W handshake + %0d, drain step cycle less W in the trials:%s",
             test_name, rise, offsets);
  end
  if (!seen_offset.exists(0) || !seen_offset.exists(1))
    fail("CNT_CLEAR sweep missed the drain step in cycle W or W + 1, so the stimulus missed its purpose");

  reg_write(REG_SCHED_WM, SCHED_WM_RESET);
  pass();
endtask

// REC_POP of a full FIFO against a CORRECTED and a DECERR record that both arrive in cycle W + 1.
// The CORRECTED record comes first in the record table and takes the freed entry, and the DECERR
// record is dropped. OVERFLOW and IRQ_REC_OVERFLOW must read 1 from cycle W + 2 and DROP_COUNT the
// drop from cycle W + 3. Each record's cycle is taken as the cycle before its interrupt rises in
// a calibration with only that interrupt enabled: the CORRECTED record from the read data at
// the PHY, the DECERR record from its AR handshake.
localparam int unsigned POP_RACE_TRIALS = 16;
localparam int unsigned POP_RACE_CALIBRATIONS = 3;
localparam logic [AXI_ADDR_W-1:0] POP_RACE_DECERR = 40'h08_0000_0000;

logic [AXI_ADDR_W-1:0] pop_race_watch = '1;
longint unsigned       pop_race_watch_ar = 0;

always @(posedge clk) begin : pop_race_monitor
  if (s_axi_arvalid && s_axi_arready && s_axi_araddr == pop_race_watch) pop_race_watch_ar = cycle;
end

// A full FIFO of DECERR records, with the interrupts cleared
task automatic pop_race_fill(ref int unsigned serial);
  record_t records[$];
  pop_records(records);
  for (int unsigned i = 0; i < 16; i++) begin
    u_axi.read(8'h06, POP_RACE_DECERR + 40'(64 * serial++));
    wait_quiet();
  end
  wait_cycles(8);
  clear_interrupts();
endtask

// The cycle before irq rises, from one read launched with only the given interrupt enabled
task automatic pop_race_event(int unsigned source, logic [AXI_ADDR_W-1:0] addr,
                              output longint unsigned event_cycle);
  reg_write(REG_INT_ENABLE, 32'h1 << source);
  clear_interrupts();
  race_irq_rise = 0;
  race_data_cycle = 0;
  pop_race_watch = addr;
  pop_race_watch_ar = 0;
  u_axi.read(8'h06, addr);
  wait_quiet();
  wait_cycles(30);
  event_cycle = race_irq_rise == 0 ? 0 : race_irq_rise - 1;
  if (event_cycle == 0) fail($sformatf("calibration read of 0x%010h raised no interrupt %0d", addr, source));
endtask

task automatic test_rec_pop_overflow_cycle();
  record_t         records[$];
  line_t           lines[$];
  logic [AXI_ADDR_W-1:0] corrected;
  logic [AXI_ADDR_W-1:0] decerr;
  logic     [31:0] value;
  longint unsigned event_cycle;
  longint unsigned launch;
  int unsigned     serial = 0;
  int unsigned     device;
  int              decode_lag = -1;
  int              decerr_lag = -1;
  int              data_lag;
  int              pop_lag;
  int              decerr_skew;
  int              pop_skew;
  int unsigned     judged[2] = '{0, 0};

  watchdog_limit = 400_000;
  start();
  device = rand_below(DEVICES);
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  program_buckets(0);
  leak_lines(0, device, 1, lines);
  corrected = line_addr(lines[0]);
  pop_records(records);

  // Record lags, each the same in every calibration or the test cannot place them
  for (int unsigned i = 0; i < POP_RACE_CALIBRATIONS && !verdict_given; i++) begin
    int lag;
    pop_race_event(IRQ_CORRECTED, corrected, event_cycle);
    if (race_data_cycle == 0) fail("corrected read gave no read data at the PHY");
    lag = int'(event_cycle) - int'(race_data_cycle);
    if (decode_lag >= 0 && lag != decode_lag)
      fail($sformatf("CORRECTED record %0d and %0d cycles after the read data in two calibrations",
                     decode_lag, lag));
    decode_lag = lag;
    data_lag = int'(race_data_cycle) - int'(pop_race_watch_ar);

    decerr = POP_RACE_DECERR + 40'(64 * serial++);
    pop_race_event(IRQ_AXI_DECERR, decerr, event_cycle);
    lag = int'(event_cycle) - int'(pop_race_watch_ar);
    if (decerr_lag >= 0 && lag != decerr_lag)
      fail($sformatf("DECERR record %0d and %0d cycles after the AR handshake in two calibrations",
                     decerr_lag, lag));
    decerr_lag = lag;
    pop_records(records);
  end
  if (verdict_given) return;
  $display("[%0d] REC_POP race: CORRECTED record %0d cycles after the read data (%0d after the AR), DECERR record %0d cycles after the AR",
           cycle, decode_lag, data_lag + decode_lag, decerr_lag);

  // The lag from a REC_POP launch to its last access cycle, on an empty FIFO
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_REC_OVERFLOW);
  race_offset = REG_REC_POP;
  @(posedge clk);
  #1;
  launch = cycle;
  reg_write(REG_REC_POP, 32'h0);
  pop_lag = int'(race_write_end) - int'(launch);

  // Launch offsets from the corrected read, corrected after every trial from what it showed
  decerr_skew = data_lag + decode_lag - decerr_lag;
  pop_skew = data_lag + decode_lag - 1 - pop_lag;

  for (int unsigned trial = 0; trial < POP_RACE_TRIALS && !verdict_given &&
       (judged[0] < 2 || judged[1] < 2); trial++) begin
    bit              late = judged[1] < judged[0];
    longint unsigned base;
    longint unsigned pop_end;
    longint unsigned read_end;
    longint unsigned corrected_cycle;
    longint unsigned decerr_cycle;
    logic     [31:0] status_before;
    logic     [31:0] status_after;

    pop_race_fill(serial);
    reg_read(REG_REC_STATUS, status_before);
    if (!status_before[0] || status_before[1]) begin
      fail($sformatf("REC_STATUS 0x%08h with 16 records", status_before));
      return;
    end
    decerr = POP_RACE_DECERR + 40'(64 * serial++);
    pop_race_watch = decerr;
    pop_race_watch_ar = 0;
    race_irq_rise = 0;
    race_data_cycle = 0;
    race_write_end = 0;

    // The REC_STATUS read is queued behind the pop, so it reads in cycle W + 3, or in W + 2
    // with the APB master back to back
    @(posedge clk);
    #1;
    base = cycle + 40;
    fork
      begin
        race_wait_until(base);
        u_axi.read(8'h06, corrected);
      end
      begin
        race_wait_until(longint'(base) + decerr_skew);
        u_axi.read(8'h06, decerr);
      end
      begin
        race_wait_until(longint'(base) + pop_skew);
        u_apb.back_to_back = !late;
        fork
          reg_write(REG_REC_POP, 32'h0);
          begin
            @(negedge clk);
            reg_read(REG_REC_STATUS, value);
            read_end = race_read_end;
          end
        join
        u_apb.back_to_back = 0;
      end
    join
    wait_quiet();
    wait_cycles(30);
    pop_end = race_write_end;
    corrected_cycle = race_data_cycle + longint'(decode_lag);
    decerr_cycle = pop_race_watch_ar + longint'(decerr_lag);
    $display("[%0d] REC_POP ending in cycle %0d, CORRECTED record in W + %0d, DECERR record in W + %0d, REC_STATUS read in W + %0d: 0x%08h, irq from W + %0d",
             cycle, pop_end, int'(corrected_cycle) - int'(pop_end),
             int'(decerr_cycle) - int'(pop_end), int'(read_end) - int'(pop_end), value,
             int'(race_irq_rise) - int'(pop_end));
    if (race_data_cycle == 0 || pop_race_watch_ar == 0 || pop_end == 0) begin
      fail("REC_POP trial: read data, DECERR AR or REC_POP write not seen at the pins");
      return;
    end
    if (corrected_cycle == pop_end + 1 && decerr_cycle == pop_end + 1) begin
      int unsigned drops_before = status_before[31:16];
      bit          counted = read_end >= pop_end + 3;
      if (read_end != pop_end + (late ? 3 : 2)) begin
        fail($sformatf("REC_STATUS read ended in cycle %0d behind a REC_POP ending in %0d",
                       read_end, pop_end));
        return;
      end
      judged[late]++;
      if (race_irq_rise != pop_end + 2)
        fail($sformatf(
             "REC_POP ending in cycle %0d, two records in cycle %0d: irq (IRQ_REC_OVERFLOW) rises in cycle %0d, expected %0d",
             pop_end, pop_end + 1, race_irq_rise, pop_end + 2));
      if (value[1] !== 1'b1 || int'(value[31:16]) != drops_before + int'(counted))
        fail($sformatf(
             "REC_POP ending in cycle %0d, two records in cycle %0d: REC_STATUS read in cycle %0d gives OVERFLOW %0b and DROP_COUNT %0d, expected 1 and %0d",
             pop_end, pop_end + 1, read_end, value[1], value[31:16], drops_before + counted));
      reg_read(REG_REC_STATUS, status_after);
      if (int'(status_after[31:16]) != drops_before + 1)
        fail($sformatf("REC_POP ending in cycle %0d, two records in cycle %0d: DROP_COUNT %0d afterwards, expected %0d",
                       pop_end, pop_end + 1, status_after[31:16], drops_before + 1));
      pop_records(records);
      if (records.size() != 16 || records[15].kind != EV_CORRECTED || records[15].addr != corrected
          || count_records(records, EV_AXI_DECERR, decerr) != 0)
        fail($sformatf(
             "REC_POP ending in cycle %0d, two records in cycle %0d: %0d records left, the last of kind %0d at 0x%010h, expected 16 ending in the CORRECTED record at 0x%010h",
             pop_end, pop_end + 1, records.size(), records.size() == 0 ? 0 : records[$].kind,
             records.size() == 0 ? '0 : records[$].addr, corrected));
    end
    decerr_skew += int'(corrected_cycle) - int'(decerr_cycle);
    pop_skew += int'(corrected_cycle) - int'(pop_end) - 1;
  end
  $display("RESULT %s: %0d trials read REC_STATUS in cycle W + 2 and %0d in W + 3 with both records in W + 1",
           test_name, judged[0], judged[1]);
  if (!verdict_given && (judged[0] == 0 || judged[1] == 0))
    fail("no trial placed both records in cycle W + 1 for a read in W + 2 and in W + 3, so the stimulus missed its purpose");

  pop_records(records);
  reg_write(REG_INT_ENABLE, INT_ALL);
  pass();
endtask
