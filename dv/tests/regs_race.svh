// Register writes that meet an interrupt, a counter step, a record or a bucket crossing in one cycle

// Cycles seen on the pins: AR handshakes, the rise of irq and the last access cycle of the
// watched APB write
longint unsigned race_ar_cycle;
longint unsigned race_irq_rise;
longint unsigned race_write_end;
longint unsigned race_data_cycle;
logic [11:0]     race_offset;
bit              race_irq_last;

always @(posedge clk) begin : race_monitor
  if (s_axi_arvalid && s_axi_arready) race_ar_cycle = cycle;
  if (irq && !race_irq_last && race_irq_rise == 0) race_irq_rise = cycle;
  if (phy_rd_valid === 1'b1) race_data_cycle = cycle;
  race_irq_last = irq;
  if (psel && penable && pready && pwrite && paddr == race_offset) race_write_end = cycle;
end

// Statistics counter steps at the ports. A command counter steps with its command on the PHY,
// CNT_POST_RESET with a read-data valid while no RD has issued since the reset, and
// CNT_BLACKLIST with the column command that lists its requester. The blacklist step is known
// only in the test's own trials, where the RDs of one requester are the only column commands and
// the race_threshold-th of them lists it.
typedef enum int unsigned {
  RACE_REFAB,
  RACE_REFSB,
  RACE_RFM,
  RACE_DRFM,
  RACE_POST_RESET,
  RACE_BLACKLIST,
  RACE_KINDS
} race_kind_e;

longint unsigned race_steps   [RACE_KINDS][$];
int unsigned     race_next_hits[RACE_KINDS];
int unsigned     race_same_hits[RACE_KINDS];
bit              race_rd_seen = 0;
int unsigned     race_threshold = 0;
int unsigned     race_trial_rds = 0;
longint unsigned race_trial_step = 0;
longint unsigned race_clear_end = 0;
longint unsigned race_read_end = 0;

function automatic void race_slot(logic valid, logic [3:0] command);
  if (valid !== 1'b1) return;
  case (cmd_e'(command))
    CMD_REFAB: race_steps[RACE_REFAB].push_back(cycle);
    CMD_REFSB: race_steps[RACE_REFSB].push_back(cycle);
    CMD_RFM:   race_steps[RACE_RFM].push_back(cycle);
    CMD_DRFM:  race_steps[RACE_DRFM].push_back(cycle);
    CMD_RD: begin
      race_rd_seen = 1;
      if (race_threshold != 0) begin
        race_trial_rds++;
        if (race_trial_rds == race_threshold) begin
          race_steps[RACE_BLACKLIST].push_back(cycle);
          race_trial_step = cycle;
        end
      end
    end
    default: ;
  endcase
endfunction

always @(posedge clk) begin : race_step_monitor
  if (rst_n !== 1'b1) begin
    race_rd_seen = 0;
  end else begin
    if (phy_rd_valid === 1'b1 && !race_rd_seen) race_steps[RACE_POST_RESET].push_back(cycle);
    race_slot(phy_cmd0_valid, phy_cmd0_cmd);
    race_slot(phy_cmd1_valid, phy_cmd1_cmd);
    if (psel && penable && pready) begin
      if (pwrite && paddr == REG_CNT_CLEAR) race_clear_end = cycle;
      if (!pwrite) race_read_end = cycle;
    end
  end
end

function automatic string race_name(race_kind_e kind);
  case (kind)
    RACE_REFAB:      return "CNT_REFAB";
    RACE_REFSB:      return "CNT_REFSB";
    RACE_RFM:        return "CNT_RFM";
    RACE_DRFM:       return "CNT_DRFM";
    RACE_POST_RESET: return "CNT_POST_RESET";
    default:         return "CNT_BLACKLIST";
  endcase
endfunction

function automatic logic [11:0] race_register(race_kind_e kind);
  case (kind)
    RACE_REFAB:      return REG_CNT_REFAB;
    RACE_REFSB:      return REG_CNT_REFSB;
    RACE_RFM:        return REG_CNT_RFM;
    RACE_DRFM:       return REG_CNT_DRFM;
    RACE_POST_RESET: return REG_CNT_POST_RESET;
    default:         return REG_CNT_BLACKLIST;
  endcase
endfunction

function automatic int unsigned race_count(race_kind_e kind, longint unsigned first,
                                           longint unsigned last);
  int unsigned count = 0;
  for (int i = 0; i < race_steps[kind].size(); i++)
    if (race_steps[kind][i] >= first && race_steps[kind][i] <= last) count++;
  return count;
endfunction

// One CNT_CLEAR, then a read of each counter given. Every counter restarts from its steps of
// cycle W + 1, so a read whose access phase ends in cycle a returns the steps of cycles W + 1 to
// a - 1.
task automatic race_clear_round(race_kind_e kinds[$]);
  longint unsigned clear_end;
  logic [31:0]     value;
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_end = race_clear_end;
  foreach (kinds[i]) begin
    race_kind_e  kind = kinds[i];
    int unsigned expected;
    reg_read(race_register(kind), value);
    expected = race_count(kind, clear_end + 1, race_read_end - 1);
    if (value[15:0] !== 16'(expected))
      fail($sformatf(
           "CNT_CLEAR ending in cycle %0d: %s read in cycle %0d reads %0d, expected %0d (steps in cycles %0d to %0d: %0d, in cycle W + 1: %0d, in cycle W: %0d)",
           clear_end, race_name(kind), race_read_end, value[15:0], expected, clear_end + 1,
           race_read_end - 1, expected, race_count(kind, clear_end + 1, clear_end + 1),
           race_count(kind, clear_end, clear_end)));
    if (race_count(kind, clear_end + 1, clear_end + 1) != 0) race_next_hits[kind]++;
    if (race_count(kind, clear_end, clear_end) != 0) race_same_hits[kind]++;
  end

  // Old steps are no longer needed
  for (int k = 0; k < RACE_KINDS; k++)
    while (race_steps[k].size() != 0 && race_steps[k][0] + 64 < clear_end)
      void'(race_steps[k].pop_front());
endtask

// Rounds of CNT_CLEAR and counter reads for the given number of cycles
task automatic race_clear_rounds(race_kind_e kinds[$], longint unsigned cycles);
  longint unsigned stop = cycle + cycles;
  while (cycle < stop && !verdict_given) begin
    race_clear_round(kinds);
    wait_cycles(rand_below(4));
  end
endtask

task automatic race_wait_until(longint unsigned at);
  while (cycle < at) begin
    @(posedge clk);
    #1;
  end
endtask

// One read, and a write to offset launched in the cycle skew after it. A skew below zero
// launches the write first. Returns the last access cycle of the write and the first cycle in
// which irq is high, or 0 where the trial may raise none.
task automatic race_trial(logic [11:0] offset, logic [31:0] data, int skew,
                          logic [AXI_ADDR_W-1:0] addr, output longint unsigned write_end,
                          output longint unsigned irq_rise, input bit irq_needed = 1);
  longint unsigned base;
  @(posedge clk);
  #1;
  base = cycle + 24;
  race_offset = offset;
  race_irq_rise = 0;
  race_write_end = 0;
  race_data_cycle = 0;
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
  if (irq_rise == 0 && irq_needed) fail("read raised no irq");
endtask

localparam int unsigned RACE_RD_LATENCY = 40;
localparam int unsigned RACE_RESETS = 3;
localparam int unsigned RACE_TRAFFIC_CYCLES = 1000;
localparam int unsigned RACE_RETURN_CYCLES = 60;
localparam int unsigned RACE_RECOVERY_CYCLES = 6000;
localparam int unsigned RACE_SAME_BANK_CYCLES = 15_000;
localparam int unsigned RACE_BL_THRESHOLD = 4;
localparam int unsigned RACE_BL_TRIALS = 12;

// Reads over both ranks, and a reset with the DRAM initialized while their RDs are in flight.
// At RD_LATENCY 40 the data of the last RDs returns after the reset, and the recovery that
// follows pays 16 refreshes per rank with REFabs and ends with RFMs, because the RAA counts
// start at their top.
task automatic race_reset_round();
  bit stop = 0;
  race_kind_e returns[$] = '{RACE_POST_RESET};
  race_kind_e recovery[$] = '{RACE_POST_RESET, RACE_REFAB, RACE_RFM};

  fork
    begin
      while (!stop) begin
        throttle(16);
        if (stop) break;
        read_line(8'h20 + 8'(rand_below(8)), line_t'(rand32()));
      end
    end
    begin
      wait_cycles(RACE_TRAFFIC_CYCLES);
      stop = 1;
      reset_dut(WRDATA_DELAY + 2);
    end
  join

  // Short rounds while the returns come in, then rounds over the recovery commands
  race_clear_rounds(returns, RACE_RETURN_CYCLES);
  race_clear_rounds(recovery, RACE_RECOVERY_CYCLES);
  restore_after_reset();
  wait_recovered();
  wait_rfm_quiet();
endtask

// Same-bank mode under the hammer guard that the reset started, so every ACT posts a DRFM and
// each refresh due brings four REFsb per rank
task automatic race_same_bank_rounds();
  bit stop = 0;
  race_kind_e kinds[$] = '{RACE_REFSB, RACE_DRFM};

  set_refresh(1, 1, ref_postpone);
  fork
    begin
      while (!stop) begin
        throttle(8);
        if (stop) break;
        read_line(8'h20 + 8'(rand_below(8)), line_t'(rand32()));
      end
    end
    begin
      race_clear_rounds(kinds, RACE_SAME_BANK_CYCLES);
      stop = 1;
    end
  join
  wait_quiet();
  set_refresh(1, 0, ref_postpone);
endtask

// Each trial sends RACE_BL_THRESHOLD reads of a requester that is not listed, one to each of
// as many banks, into an idle controller, so their RDs are the only column commands and the
// last one lists the requester. The first trial has no clear and gives the lag from the launch
// to that RD. The later ones launch the CNT_CLEAR around it, placing its last access cycle W
// at RACE_BL_SHIFT from the listing RD as the recent trials predict. A refresh or a DRFM of
// the hammer guard can delay one trial's RDs by a few hundred cycles, so the lag is the median
// of the last three trials' lags.
//
// The list also clears every BL_INTERVAL cycles, which would lose a listing that falls just
// before a clear. Each trial therefore first writes a BL_INTERVAL of 1, which clears the list
// within three cycles, and then the full interval, so the next clear is RACE_BL_INTERVAL cycles
// away and the trial must end before it.
localparam int unsigned RACE_BL_INTERVAL = 4096;
localparam int RACE_BL_SHIFT[RACE_BL_TRIALS] = '{-1, 0, -1, -2, -1, 1, -1, 0, -1, -3, -1, 2};

task automatic race_blacklist_restart(int unsigned trial);
  logic [31:0] status;
  reg_write_taken(REG_BLACKLIST, 32'(1 << 16) | RACE_BL_THRESHOLD, "BLACKLIST interval 1");
  wait_cycles(4);
  reg_read(REG_STATUS, status);
  if (status[STATUS_BLACKLIST+:REQUESTERS] != '0)
    fail($sformatf("blacklist trial %0d: STATUS.BLACKLIST reads %h after a BL_INTERVAL of 1",
                   trial, status[STATUS_BLACKLIST+:REQUESTERS]));
  reg_write_taken(REG_BLACKLIST, (RACE_BL_INTERVAL << 16) | RACE_BL_THRESHOLD,
                  "BLACKLIST threshold");
endtask

task automatic race_blacklist_rounds();
  race_kind_e      kinds[$] = '{RACE_BLACKLIST};
  int              lags[$];
  int              lag = 0;
  int              apb_delay = 2;
  logic [31:0]     status;

  // A read of requester 0 ends any run left by the traffic before
  read_line(req_id(0), make_line(1, 2, rand_below(65536), 0));
  wait_quiet();
  for (int unsigned trial = 0; trial <= RACE_BL_TRIALS && !verdict_given; trial++) begin
    int unsigned     requester = 1 + trial % (REQUESTERS - 1);
    longint unsigned launch;
    longint unsigned restart;
    longint unsigned step;
    int              skew = 0;

    race_blacklist_restart(trial);
    restart = cycle;

    // The DRFMs of the last trial's ACTs and their tDRFM are over by then
    wait_cycles(400 + rand_below(8));
    race_trial_rds = 0;
    race_threshold = RACE_BL_THRESHOLD;
    @(posedge clk);
    #1;
    launch = cycle;
    if (trial != 0) skew = lag + RACE_BL_SHIFT[trial-1] - apb_delay;
    fork
      begin
        for (int unsigned i = 0; i < RACE_BL_THRESHOLD; i++)
          read_line(req_id(requester, i), make_line(0, 4 * i + 1, rand_below(65536), 0));
      end
      begin
        if (trial != 0) begin
          if (skew > 0) race_wait_until(launch + longint'(skew));
          race_clear_round(kinds);
        end
      end
    join
    wait_quiet();
    wait_cycles(8);
    race_threshold = 0;
    if (race_trial_rds != RACE_BL_THRESHOLD) begin
      fail($sformatf("blacklist trial %0d: %0d RDs at the PHY, expected %0d", trial,
                     race_trial_rds, RACE_BL_THRESHOLD));
      return;
    end
    step = race_trial_step;
    if (trial != 0) begin
      $display("  blacklist trial %0d: listing RD %0d cycles after the launch, W - listing %0d (aimed at %0d)",
               trial, step - launch, longint'(race_clear_end) - longint'(step),
               RACE_BL_SHIFT[trial-1]);
      apb_delay = int'(race_clear_end - launch) - (skew > 0 ? skew : 0);
    end
    lags.push_back(int'(step - launch));
    if (lags.size() > 3) void'(lags.pop_front());
    begin : median
      int recent[$] = lags;
      recent.sort();
      lag = recent[recent.size() / 2];
    end
    reg_read(REG_STATUS, status);
    if (cycle - restart >= RACE_BL_INTERVAL - 8) begin
      fail($sformatf("blacklist trial %0d: %0d cycles from the interval restart to the STATUS read, more than the trial allows",
                     trial, cycle - restart));
      return;
    end
    if (!status[STATUS_BLACKLIST+requester])
      fail($sformatf("blacklist trial %0d: requester %0d not listed after %0d column commands",
                     trial, requester, RACE_BL_THRESHOLD));
  end
  reg_write_taken(REG_BLACKLIST, BLACKLIST_RESET, "BLACKLIST reset value");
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

  watchdog_limit = 400_000;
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

  // REC_POP on a full FIFO: a record in cycle W + 1 sees the occupancy after the pop and is placed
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

    // Only a record of cycle W or earlier finds the FIFO full. Its drop sets OVERFLOW, which
    // the pop then clears.
    dropped = lag <= 1;
    reg_read(REG_REC_STATUS, value);
    drops = value[31:16] - status_full[31:16];
    if (value[1] !== 1'b0 || drops != int'(dropped))
      fail($sformatf(
           "REC_POP ending in cycle %0d, record in cycle %0d: OVERFLOW %0b and %0d drops, expected 0 and %0d",
           write_end, irq_rise - 1, value[1], drops, dropped));
    reg_read(REG_INT_STATUS, value);
    if (value[IRQ_REC_OVERFLOW] !== dropped)
      fail($sformatf("REC_POP ending in cycle %0d, record in cycle %0d: IRQ_REC_OVERFLOW reads %0b, expected %0b",
                     write_end, irq_rise - 1, value[IRQ_REC_OVERFLOW], dropped));
    pop_records(records);
    if (records.size() != (dropped ? 15 : 16))
      fail($sformatf("REC_POP ending in cycle %0d, record in cycle %0d: %0d records left, expected %0d",
                     write_end, irq_rise - 1, records.size(), dropped ? 15 : 16));
    else if (!dropped && records[records.size() - 1].addr != last)
      fail($sformatf("REC_POP ending in cycle %0d, record in cycle %0d: last record at 0x%010h, expected 0x%010h",
                     write_end, irq_rise - 1, records[records.size() - 1].addr, last));
  end
  if (!seen_close.exists(1) || !seen_close.exists(2))
    fail("REC_POP sweep missed the record in cycle W or W + 1");
  pop_records(records);

  // Statistics counters. Each round is a CNT_CLEAR and reads of the counters, and the rounds run
  // while the events come, so that some of them fall into cycle W or W + 1.
  foreach (race_next_hits[k]) begin
    race_next_hits[k] = 0;
    race_same_hits[k] = 0;
  end
  set_rd_latency(RACE_RD_LATENCY);
  for (int unsigned round = 0; round < RACE_RESETS && !verdict_given; round++) race_reset_round();
  race_same_bank_rounds();
  race_blacklist_rounds();

  begin
    string summary = "";
    for (int k = 0; k < RACE_KINDS; k++)
      summary = {summary, $sformatf(" %s %0d/%0d", race_name(race_kind_e'(k)), race_next_hits[k],
                                    race_same_hits[k])};
    $display("RESULT %s: CNT_CLEAR rounds with a step in cycle W + 1 / in cycle W:%s", test_name,
             summary);
  end
  for (int k = 0; k < RACE_KINDS; k++)
    if (race_next_hits[k] == 0)
      fail($sformatf("no CNT_CLEAR round met a step of %s in cycle W + 1, so the stimulus missed its purpose",
                     race_name(race_kind_e'(k))));

  pass();
endtask

// MARK CLEAR against a crossing. At BUCKET_THRESHOLD 2 the second corrected line of a device
// crosses. A corrected line whose read data is on the PHY in cycle d is reported to scrub in
// cycle r = d + 9, raises its bucket in r + 1 and has its crossing decided in r + 2.
localparam int unsigned MARK_RACE_THRESHOLD = 2;
localparam int unsigned MARK_RACE_REPORT_LAG = 9;
localparam int unsigned MARK_RACE_SPREAD = 4;
localparam logic [31:0] MARK_RACE_CLEAR = 32'h1 << MARK_CLEAR;

// The sweep goes on past a mismatch, so that every offset is judged, and fails with the first
string       mark_race_first = "";
int unsigned mark_race_errors = 0;

function automatic void mark_race_error(string message);
  if (mark_race_errors == 0) mark_race_first = message;
  mark_race_errors++;
  $display("[%0d] MARK race mismatch: %s", cycle, message);
endfunction

// Three fresh lines of rank 0 with one symbol error in the device, and the first of them read,
// so the device's bucket holds 1 and the rank has no mark
task automatic mark_race_prepare(int unsigned device, ref line_t lines[$]);
  record_t records[$];
  reg_write(REG_MARK, MARK_RACE_CLEAR);
  leak_lines(0, device, 3, lines);
  read_line(8'h22, lines[0]);
  wait_quiet();
  wait_cycles(20);
  pop_records(records);
  clear_interrupts();
endtask

// Cycles from the launch of a write on an idle APB master to its last access cycle
task automatic mark_race_write_lag(output longint unsigned lag);
  longint unsigned launch;
  race_offset = REG_INT_ENABLE;
  race_write_end = 0;
  race_wait_until(cycle + 4);
  launch = cycle;
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_DEV_MARKED);
  wait_cycles(2);
  if (race_write_end == 0) fail("INT_ENABLE write not seen on the APB pins");
  lag = race_write_end - launch;
endtask

// One corrected read, and a MARK CLEAR launched from the cycle of its read data at the PHY, so
// that the line is reported offset cycles after the last access cycle of the write (r - W). We
// time the launch from the data rather than from AR so that the read's own latency does not move
// the offset.
task automatic mark_race_trial(logic [AXI_ADDR_W-1:0] addr, int offset,
                               longint unsigned write_lag, output longint unsigned write_end);
  @(posedge clk);
  #1;
  race_offset = REG_MARK;
  race_write_end = 0;
  race_data_cycle = 0;
  fork
    u_axi.read(8'h06, addr);
    begin
      longint unsigned data_at;
      longint launch;
      do @(posedge clk); while (phy_rd_valid !== 1'b1);
      data_at = cycle;
      #1;
      launch = longint'(data_at + MARK_RACE_REPORT_LAG) - offset - longint'(write_lag);
      if (launch <= longint'(data_at)) begin
        fail($sformatf("MARK race: offset %0d needs a launch in cycle %0d, before the read data of cycle %0d is seen",
                       offset, launch, data_at));
      end else begin
        race_wait_until(launch);
        reg_write(REG_MARK, MARK_RACE_CLEAR);
      end
    end
  join
  wait_quiet();
  wait_cycles(8);
  write_end = race_write_end;
  if (write_end == 0) fail("MARK write not seen on the APB pins");
endtask

task automatic test_mark_clear_race();
  int unsigned     device;
  line_t           lines[$];
  record_t         records[$];
  longint unsigned write_end;
  longint unsigned irq_rise;
  longint unsigned write_lag;
  bit              seen_offset[int];
  bit              valid;
  int unsigned     marked;
  logic [31:0]     status;

  watchdog_limit = 400_000;
  start();
  device = rand_below(DEVICES);
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  program_buckets(MARK_RACE_THRESHOLD);
  mark_race_write_lag(write_lag);

  // A crossing with no write in the way
  mark_race_prepare(device, lines);
  race_trial(REG_INT_ENABLE, 32'h1 << IRQ_DEV_MARKED, 200, line_addr(lines[1]), write_end,
             irq_rise);
  if (race_data_cycle == 0) begin
    fail("calibration read gave no read data at the PHY");
    return;
  end
  expect_mark(0, device, "second corrected line with no write in the way");
  $display("[%0d] MARK race: device %0d, IRQ_DEV_MARKED %0d cycles after the read data, write end %0d cycles after its launch",
           cycle, device, irq_rise - race_data_cycle, write_lag);

  // Sweep. With o = r - W: o <= -2 marks the device before the write, which then clears the
  // mark. At o = -1 the crossing of W + 1 is dropped and the rise of W is emptied. From o = 0 the
  // rise is counted in the emptied bucket, so the third line crosses.
  for (int planned = -int'(MARK_RACE_SPREAD); planned <= int'(MARK_RACE_SPREAD) && !verdict_given;
       planned++) begin
    int offset;
    bit marked_before;
    bit rise_kept;

    mark_race_prepare(device, lines);
    mark_race_trial(line_addr(lines[1]), planned, write_lag, write_end);
    if (race_data_cycle == 0) begin
      fail("race read gave no read data at the PHY");
      return;
    end
    offset = int'(race_data_cycle + MARK_RACE_REPORT_LAG) - int'(write_end);
    seen_offset[offset] = 1;
    marked_before = offset <= -2;
    rise_kept = offset >= 0;

    read_mark(0, valid, marked);
    pop_records(records);
    reg_read(REG_INT_STATUS, status);
    $display("[%0d] MARK race: CLEAR ending in cycle %0d, second line reported in cycle %0d (r - W = %0d, planned %0d): mark %0b, %0d DEV_MARKED",
             cycle, write_end, race_data_cycle + MARK_RACE_REPORT_LAG, offset, planned, valid,
             count_records(records, EV_DEV_MARKED));
    if (valid)
      mark_race_error($sformatf("MARK CLEAR ending in cycle %0d, line reported in cycle %0d: rank 0 has device %0d marked after the write",
                     write_end, race_data_cycle + MARK_RACE_REPORT_LAG, marked));
    if (count_records(records, EV_DEV_MARKED) != int'(marked_before) ||
        status[IRQ_DEV_MARKED] !== marked_before)
      mark_race_error($sformatf("MARK CLEAR ending in cycle %0d, line reported in cycle %0d: %0d DEV_MARKED records and IRQ_DEV_MARKED %0b, expected %0d and %0b",
                     write_end, race_data_cycle + MARK_RACE_REPORT_LAG,
                     count_records(records, EV_DEV_MARKED), status[IRQ_DEV_MARKED],
                     marked_before, marked_before));
    clear_interrupts();

    // The third line crosses only if the bucket kept the second line's rise
    read_line(8'h22, lines[2]);
    wait_quiet();
    wait_cycles(20);
    read_mark(0, valid, marked);
    if (valid !== rise_kept || (valid && marked != device))
      mark_race_error($sformatf("MARK CLEAR ending in cycle %0d, line reported in cycle %0d: after a third line rank 0 mark %0b device %0d, expected mark %0b device %0d",
                     write_end, race_data_cycle + MARK_RACE_REPORT_LAG, valid, marked, rise_kept, device));
    pop_records(records);
    clear_interrupts();
  end
  if (mark_race_errors != 0) fail(mark_race_first);
  else if (!seen_offset.exists(-2) || !seen_offset.exists(-1) || !seen_offset.exists(0))
    fail("MARK sweep missed a report in cycle W - 2, W - 1 or W, so the stimulus missed its purpose");

  reg_write(REG_MARK, MARK_RACE_CLEAR);
endtask
