// Scheduler bounds: read wait under write saturation, hit limits, blacklist service, ACT rate

bit          sched_stop = 0;
int unsigned reads_issued [REQUESTERS];

function automatic logic [7:0] req_id(int unsigned req, int unsigned index = 0);
  return 8'((index % 32) * REQUESTERS + req);
endfunction

function automatic int unsigned reads_in_flight(int unsigned req);
  return reads_issued[req] - model.r_beats_by_req[req];
endfunction

function automatic int unsigned cycles_of(int unsigned nck);
  return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
endfunction

// Keep depth single-line reads of one requester in flight, over the given lines in turn
task automatic feed_reads(int unsigned req, int unsigned depth, line_t lines[$]);
  int unsigned next = 0;
  while (!sched_stop) begin
    if (reads_in_flight(req) < depth) begin
      read_line(req_id(req, next), lines[next % lines.size()]);
      reads_issued[req]++;
      next++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// Full-line writes to random lines of both ranks, one W beat a cycle while WREADY is high
task automatic feed_writes(int unsigned count, int unsigned first_req, int unsigned reqs);
  for (int unsigned i = 0; i < count && !sched_stop; i++) begin
    while (u_axi.aw_backlog() > 6) @(posedge clk);
    write_line(req_id(first_req + i % reqs, i / reqs), line_t'(rand32()), random_data());
  end
endtask

function automatic void random_lines(ref line_t lines[$], input int unsigned count,
                                     input int unsigned rank = 2, input int unsigned skip_bank = 99);
  lines.delete();
  while (lines.size() < count) begin
    line_t line = line_t'(rand32());
    dram_loc_t loc = line_to_loc(line);
    if (rank < RANKS && loc.rank != rank) continue;
    if (loc.bank == skip_bank) continue;
    lines.push_back(line);
  end
endfunction

task automatic set_field(logic [11:0] offset, int unsigned lsb, int unsigned width,
                         int unsigned value);
  logic [31:0] data;
  logic [31:0] mask = 32'(((64'd1 << width) - 1) << lsb);
  reg_read(offset, data);
  data = (data & ~mask) | ((32'(value) << lsb) & mask);
  reg_write(offset, data);
endtask

task automatic set_blacklist_enable(bit enable);
  logic [31:0] ctrl;
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_BL_ENABLE] = enable;
  reg_write(REG_CTRL, ctrl);
endtask

// Full-line writes saturate the write queue from both ranks while a reader keeps four reads in
// flight. The specification gives no figure for the wait, so we take the one that its drain
// rules imply: a read waits for at most one drain, which ends on READ_AGE.RD_AGE_LIMIT once
// DRAIN_CFG.WR_MIN WRs have issued, and fewer than DRAIN_CFG.RD_MIN reads are queued, so all of
// them issue in the read phase that follows. On top of the read's mean unloaded latency,
// measured here first, we allow the write recovery and precharge of a bank that a WR left open
// (CWL + 4 + tWR + tRP) and one row cycle (tRC). Refresh is turned off after recovery so that
// the figure is about writes alone.
task automatic test_drain_read_wait();
  line_t           probe_lines[$];
  longint unsigned unloaded;
  longint unsigned loaded;
  longint unsigned bound;
  longint unsigned begin_cycle;
  int unsigned     drains;
  int unsigned     wr_before;
  timing_t         t = TIMING_DEFAULT;

  watchdog_limit = 120_000;
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);

  // Unloaded latency of single reads
  random_lines(probe_lines, 32);
  foreach (probe_lines[i]) begin
    read_line(req_id(2), probe_lines[i]);
    wait_quiet();
  end
  unloaded = model.lat_sum[2] / model.lat_count[2];
  bound = unloaded + READ_AGE_RESET + cycles_of(t.cwl + 4 + t.wr + t.rp) + cycles_of(t.rc);

  // Saturating writes with reads
  model.clear_stats();
  reads_issued[2] = 0;
  wr_before = wr_commands;
  begin_cycle = cycle;
  sched_stop = 0;
  random_lines(probe_lines, 4000);
  fork
    begin
      feed_writes(2500, 4, 4);
      sched_stop = 1;
    end
    begin
      int unsigned next = 0;
      while (!sched_stop) begin
        if (reads_in_flight(2) < 4) begin
          wait_ar_free();
          read_line(req_id(2, next), probe_lines[next]);
          reads_issued[2]++;
          next++;
        end else begin
          @(posedge clk);
        end
      end
    end
  join
  wait_quiet(60_000);
  loaded = model.lat_max[2];
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  $display("RESULT drain_read_wait: worst read latency %0d cycles under saturating writes (bound %0d, unloaded mean %0d), %0d reads, %0d WRs in %0d drains, %0d cycles",
           loaded, bound, unloaded, model.lat_count[2], wr_commands - wr_before, drains,
           cycle - begin_cycle);
  if (drains == 0) fail("no write drain started, so the stimulus missed its purpose");
  if (loaded > bound)
    fail($sformatf(
         "a read waited %0d cycles under saturating writes, bound %0d", loaded, bound));
endtask

// The AR channel is shared, so a probe waits for the BFM queue to be short
task automatic wait_ar_free();
  while (u_axi.ar_backlog() > 1) @(posedge clk);
endtask

// A hot row takes 16 queued reads in rank 0 bank 5 while a second requester reads the other
// banks of rank 0, so ACTs in the rank stop only for refresh. A refresh is pending from the
// cycle in which it falls due, counted from the rise of phy_init_done, until its REFab. In that
// time the hot row takes at most MAINT_HIT column commands plus the one that may already have
// been chosen when the block reached the scheduler. Its hits share the rank's column commands
// with the reads of the second requester, at most OTHER_DEPTH of them, which are ordered by age
// with the hits, so the last hot hit can come MAINT_HIT + OTHER_DEPTH column commands after the
// first, each up to tCCD_L apart. The ACTs of the rank therefore resume within that time and the
// close of the hot row (tRTP), or the close of a row opened just before the refresh fell due
// (tRAS), then tRP and tRFC after the due cycle, plus SLACK cycles for the scheduler and issue
// pipeline, which the specification gives no figure for.
task automatic test_maint_hit_limit();
  localparam int unsigned HOT_BANK = 5;
  localparam int unsigned HOT_ROW = 100;
  localparam int unsigned SLACK = 8;
  localparam int unsigned CHOSEN = 1;
  localparam int unsigned OTHER_DEPTH = 8;
  line_t           hot[$];
  line_t           other[$];
  timing_t         t = TIMING_DEFAULT;
  int unsigned     maint_hit = (HIT_LIMIT_RESET >> HIT_LIMIT_MAINT_HIT) & 8'hFF;
  longint unsigned interval = longint'(t.refi) / NCK_PER_CYCLE;
  int unsigned     close_nck;
  longint unsigned bound;
  longint unsigned worst = 0;
  longint unsigned worst_act_gap = 0;
  longint unsigned last_act = 0;
  longint unsigned due = 0;
  longint unsigned refab_cycle = 0;
  int unsigned     gaps = 0;
  int unsigned     hot_cas = 0;
  int unsigned     worst_cas = 0;
  int unsigned     late_acts = 0;
  bit              pending = 0;
  bit              resumed = 1;
  string           hot_cycles;
  longint unsigned start_cycle;
  longint unsigned stop_cycle;

  watchdog_limit = 100_000;
  start();
  set_blacklist_enable(0);
  wait_recovered();
  close_nck = (maint_hit + OTHER_DEPTH) * t.ccd_l + t.rtp;
  if (close_nck < t.ras) close_nck = t.ras;
  bound = cycles_of(close_nck + t.rp + t.rfc) + SLACK;

  for (int unsigned col = 0; col < 16; col++) hot.push_back(make_line(0, HOT_BANK, HOT_ROW, col));
  random_lines(other, 512, 0, HOT_BANK);
  cmd_log.delete();
  log_enable = 1;
  sched_stop = 0;
  start_cycle = cycle;
  fork
    feed_reads(1, 16, hot);
    feed_reads(2, OTHER_DEPTH, other);
    begin
      wait_cycles(3 * cycles_of(t.refi) + 200);
      sched_stop = 1;
      stop_cycle = cycle;
    end
  join
  log_enable = 0;
  wait_quiet();

  // Refresh due cycles of rank 0 from the rise of phy_init_done, after the recovery refreshes
  due = init_cycle + interval * ((start_cycle - init_cycle) / interval + 1);
  foreach (cmd_log[i]) begin
    cmd_entry_t entry = cmd_log[i];
    if (entry.rank != 0) continue;
    if (!pending && refab_cycle == 0 && entry.cycle >= due) begin
      pending = 1;
      hot_cas = 0;
      hot_cycles = "";
    end
    case (entry.cmd)
      CMD_ACT: begin
        if (last_act != 0 && entry.cycle - last_act > worst_act_gap)
          worst_act_gap = entry.cycle - last_act;
        last_act = entry.cycle;
        if (pending) late_acts++;
        if (refab_cycle != 0) begin
          if (entry.cycle - due > worst) worst = entry.cycle - due;
          $display("maint_hit_limit: refresh due in %0d, %0d hot-row column commands before its REFab (cycles%s), REFab in %0d, first ACT in %0d",
                   due, hot_cas, hot_cycles, refab_cycle, entry.cycle);
          refab_cycle = 0;
          due += interval;
        end
      end
      CMD_RD, CMD_WR: if (pending && entry.bank == HOT_BANK) begin
        hot_cas++;
        hot_cycles = $sformatf("%s %0d%s", hot_cycles, entry.cycle, entry.ap ? " ap" : "");
      end
      CMD_REFAB: if (pending) begin
        pending = 0;
        gaps++;
        refab_cycle = entry.cycle;
        if (hot_cas > worst_cas) worst_cas = hot_cas;
      end
      default: ;
    endcase
  end
  if (refab_cycle != 0 && stop_cycle - due > worst) worst = stop_cycle - due;
  $display("RESULT maint_hit_limit: %0d REFab of rank 0 in %0d cycles, ACTs of rank 0 resumed at most %0d cycles after a refresh fell due (bound %0d), longest ACT gap %0d cycles, at most %0d hot-row column commands while a refresh was pending (MAINT_HIT %0d plus %0d chosen), %0d ACTs while pending",
           gaps, stop_cycle - start_cycle, worst, bound, worst_act_gap, worst_cas, maint_hit,
           CHOSEN, late_acts);
  if (gaps == 0) fail("no REFab of rank 0 while the hot row was busy, stimulus missed");
  else if (worst > bound)
    fail($sformatf("ACTs to rank 0 resumed %0d cycles after a refresh fell due, bound %0d", worst,
                   bound));
  else if (worst_cas > maint_hit + CHOSEN)
    fail($sformatf("%0d hot-row column commands while a refresh was pending, MAINT_HIT %0d plus %0d chosen",
                   worst_cas, maint_hit, CHOSEN));
endtask

// Two requesters keep 32 hits to one row queued while a third keeps a miss queued to the same
// bank. Every ACT of the hot row taken while the miss waited is followed by at most ROW_HIT
// column commands. A miss counts as queued once a read of its requester has been in flight for
// SETTLE cycles, which covers the wait in the shared AR queue of the bus-functional model.
task automatic test_row_hit_limit();
  localparam int unsigned BANK = 9;
  localparam int unsigned HOT_ROW = 300;
  localparam int unsigned SETTLE = 40;
  line_t           hot[$];
  line_t           miss[$];
  int unsigned     row_hit = (HIT_LIMIT_RESET >> HIT_LIMIT_ROW_HIT) & 8'hFF;
  int unsigned     worst = 0;
  int unsigned     count = 0;
  int unsigned     periods = 0;
  bit              counting = 0;
  bit              open = 0;

  watchdog_limit = 100_000;
  start();
  set_blacklist_enable(0);
  wait_recovered();
  for (int unsigned col = 0; col < 64; col++) hot.push_back(make_line(0, BANK, HOT_ROW, col));
  miss.push_back(make_line(0, BANK, HOT_ROW + 7, 3));
  miss.push_back(make_line(0, BANK, HOT_ROW + 9, 5));

  cmd_log.delete();
  log_enable = 1;
  sched_stop = 0;
  fork
    feed_reads(1, 16, hot);
    feed_reads(2, 16, hot);
    feed_reads(3, 2, miss);
    begin
      for (int unsigned i = 0; i < 6000; i++) begin
        @(posedge clk);
        log_mark = (reads_in_flight(3) != 0) ? log_mark + 1 : 0;
      end
      sched_stop = 1;
    end
  join
  log_enable = 0;
  wait_quiet();

  // Column commands per ACT of the hot row, for ACTs with the miss waiting since SETTLE cycles
  foreach (cmd_log[i]) begin
    cmd_entry_t entry = cmd_log[i];
    if (entry.rank != 0 || entry.bank != BANK) continue;
    if (entry.cmd == CMD_ACT) begin
      open = 1;
      counting = (entry.row == HOT_ROW) && entry.mark > SETTLE;
      count = 0;
    end
    if ((entry.cmd == CMD_RD || entry.cmd == CMD_WR) && open) begin
      count++;
      if (entry.ap) open = 0;
    end
    if (entry.cmd == CMD_PRE) open = 0;
    if (!open && counting) begin
      periods++;
      if (count > worst) worst = count;
      counting = 0;
    end
  end
  $display("RESULT row_hit_limit: at most %0d column commands per ACT of the hot row over %0d ACTs with a miss queued (ROW_HIT %0d), miss latency max %0d cycles",
           worst, periods, row_hit, model.lat_max[3]);
  if (periods == 0) fail("no ACT of the hot row with the miss queued, stimulus missed");
  if (worst > row_hit)
    fail($sformatf("%0d column commands after one ACT with a miss queued, ROW_HIT %0d", worst,
                   row_hit));
endtask

// Reads of one requester to 48 rows of one bank, 16 in flight at a time from right after a
// refresh, so that the requester is blacklisted part way through: each ACT should follow the
// previous one by about tRC.
task automatic test_act_to_act_miss();
  localparam int unsigned BANK = 17;
  localparam int unsigned ROWS = 48;
  timing_t         t = TIMING_DEFAULT;
  int unsigned     limit = cycles_of(t.rc) + 4;
  longint unsigned previous = 0;
  longint unsigned worst = 0;
  longint unsigned total = 0;
  int unsigned     intervals = 0;
  int unsigned     refab_before;

  watchdog_limit = 60_000;
  start();
  wait_recovered();

  // Start right after a REFab of rank 1, so that no refresh falls inside the sequence
  refab_before = u_dram.cnt_refab;
  while (u_dram.cnt_refab == refab_before) @(posedge clk);
  wait_cycles(cycles_of(t.rfc) + 4);

  cmd_log.delete();
  log_enable = 1;
  reads_issued[1] = model.r_beats_by_req[1];
  for (int unsigned i = 0; i < ROWS; i++) begin
    while (reads_in_flight(1) >= AR_QUEUE_DEPTH) @(posedge clk);
    read_line(req_id(1), make_line(1, BANK, 1000 + 5 * i, i));
    reads_issued[1]++;
  end
  wait_quiet();
  log_enable = 0;

  foreach (cmd_log[i]) begin
    if (cmd_log[i].rank != 1) continue;
    if (cmd_log[i].cmd == CMD_REFAB) previous = 0;
    if (cmd_log[i].cmd != CMD_ACT || cmd_log[i].bank != BANK) continue;
    if (previous != 0) begin
      intervals++;
      total += cmd_log[i].cycle - previous;
      if (cmd_log[i].cycle - previous > worst) worst = cmd_log[i].cycle - previous;
    end
    previous = cmd_log[i].cycle;
  end
  if (intervals == 0) begin
    fail("no two ACTs to the bank, stimulus missed");
    return;
  end
  $display("RESULT act_to_act_miss: ACT-to-ACT mean %0d.%0d cycles, max %0d over %0d intervals (tRC %0d cycles, limit %0d)",
           total / intervals, (10 * total / intervals) % 10, worst, intervals, cycles_of(t.rc),
           limit);
  if (worst > limit)
    fail($sformatf("ACT-to-ACT of back-to-back misses reaches %0d cycles, limit tRC + 4 = %0d",
                   worst, limit));
endtask

// A blacklisted requester keeps old reads queued while writes saturate the queue. Every drain
// must still issue WR_MIN WRs, and the write queue must empty. Drains are seen by polling
// STATUS.DRAIN_MODE, which takes a few cycles per read, so we judge the mean count of WRs over
// the drains that ended while writes were still arriving.
task automatic test_blacklist_drain();
  localparam int unsigned BLACKLISTED = 3;
  line_t       probe_lines[$];
  int unsigned wr_min = (DRAIN_CFG_RESET >> DRAIN_CFG_WR_MIN) & 8'hFF;
  int unsigned drains = 0;
  int unsigned drain_writes = 0;
  int unsigned rise_writes = 0;
  int unsigned fewest = '1;
  bit          feeding = 1;
  bit          in_drain = 0;
  bit          polling = 1;
  bit          still_blacklisted;
  logic [31:0] status;

  watchdog_limit = 150_000;
  start();
  set_field(REG_BLACKLIST, BLACKLIST_BL_INTERVAL, 16, 16'hFFFF);
  wait_recovered();

  // Sixteen hits in a row blacklist the requester
  u_axi.read(req_id(BLACKLISTED), line_addr(make_line(0, 2, 50, 0)), 8'd15);
  reads_issued[BLACKLISTED] = 16;
  wait_quiet();
  reg_read(REG_STATUS, status);
  if (!status[STATUS_BLACKLIST+BLACKLISTED]) begin
    fail($sformatf("requester %0d not blacklisted after 16 grants (STATUS 0x%08h)", BLACKLISTED,
                   status));
    return;
  end

  random_lines(probe_lines, 512);
  sched_stop = 0;
  fork
    begin
      feed_writes(2000, 0, 3);
      sched_stop = 1;
      feeding = 0;
      wait_quiet(80_000);
      polling = 0;
    end
    feed_reads(BLACKLISTED, 4, probe_lines);
    while (polling) begin
      reg_read(REG_STATUS, status);
      if (feeding) still_blacklisted = status[STATUS_BLACKLIST+BLACKLISTED];
      if (status[STATUS_DRAIN_MODE] && !in_drain) rise_writes = wr_commands;
      if (!status[STATUS_DRAIN_MODE] && in_drain && feeding) begin
        drains++;
        drain_writes += wr_commands - rise_writes;
        if (wr_commands - rise_writes < fewest) fewest = wr_commands - rise_writes;
      end
      in_drain = status[STATUS_DRAIN_MODE];
    end
  join
  wait_host_idle();
  $display("RESULT blacklist_drain: %0d drains ended under load with %0d WRs, %0d.%0d per drain (fewest %0d, WR_MIN %0d), requester blacklisted at the end of the writes %0d",
           drains, drain_writes, (drains == 0) ? 0 : drain_writes / drains,
           (drains == 0) ? 0 : (10 * drain_writes / drains) % 10, (drains == 0) ? 0 : fewest,
           wr_min, still_blacklisted);
  if (drains < 2) fail($sformatf("%0d drains ended while writes saturated the queue", drains));
  else if (drain_writes < wr_min * drains)
    fail($sformatf("%0d WRs in %0d drains, fewer than WR_MIN = %0d per drain", drain_writes,
                   drains, wr_min));
endtask

// A blacklisted requester against three saturating competitors, all in rank 0, so that a
// competitor ACT is ready whenever tRRD_S and tFAW let the rank take one. The specification
// says only that a blacklisted requester is served when nothing else can be, and the list
// clears every BL_INTERVAL cycles. We take the bound to be BL_INTERVAL plus the worst latency that a probe
// of a requester that is not blacklisted sees under the same load.
task automatic test_blacklist_bound();
  localparam int unsigned BLACKLISTED = 3;
  localparam int unsigned PROBE = 6;
  localparam int unsigned INTERVAL = 2048;
  line_t           lines[$];
  line_t           probe_lines[$];
  longint unsigned bound;
  logic     [31:0] status;

  watchdog_limit = 100_000;
  start();
  set_field(REG_BLACKLIST, BLACKLIST_BL_INTERVAL, 16, INTERVAL);
  wait_recovered();
  random_lines(lines, 2048, 0);
  random_lines(probe_lines, 512, 0);

  // Blacklist the requester, then start the competitors and the probes at once
  u_axi.read(req_id(BLACKLISTED), line_addr(make_line(1, 6, 70, 0)), 8'd15);
  reads_issued[BLACKLISTED] = 16;
  wait_quiet();
  reg_read(REG_STATUS, status);
  if (!status[STATUS_BLACKLIST+BLACKLISTED]) begin
    fail($sformatf("requester %0d not blacklisted after 16 grants (STATUS 0x%08h)", BLACKLISTED,
                   status));
    return;
  end
  model.clear_stats();
  foreach (reads_issued[r]) reads_issued[r] = 0;

  sched_stop = 0;
  fork
    feed_reads(0, 16, lines);
    feed_reads(1, 16, lines);
    feed_reads(2, 16, lines);
    feed_reads(BLACKLISTED, 1, probe_lines);
    feed_reads(PROBE, 1, probe_lines);
    begin
      wait_cycles(2 * INTERVAL + 500);
      sched_stop = 1;
    end
  join
  wait_quiet();
  bound = INTERVAL + model.lat_max[PROBE];
  $display("RESULT blacklist_bound: blacklisted requester served within %0d cycles (mean %0d over %0d reads), bound %0d, probe max %0d, competitors %0d reads",
           model.lat_max[BLACKLISTED],
           model.lat_sum[BLACKLISTED] / (model.lat_count[BLACKLISTED] == 0 ? 1 : model.lat_count[BLACKLISTED]),
           model.lat_count[BLACKLISTED], bound, model.lat_max[PROBE],
           model.r_beats_by_req[0] + model.r_beats_by_req[1] + model.r_beats_by_req[2]);
  if (model.lat_max[BLACKLISTED] > bound)
    fail($sformatf("blacklisted requester waited %0d cycles, bound %0d",
                   model.lat_max[BLACKLISTED], bound));
endtask
