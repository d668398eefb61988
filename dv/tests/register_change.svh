// Legal register writes under traffic: blacklist interval, read age limit and timing commit

// STATUS polls
task automatic poll_listed(int unsigned req, bit value, longint unsigned limit,
                           output longint unsigned at);
  logic [31:0] status;
  longint unsigned begin_cycle = cycle;
  longint unsigned read_start;
  at = 0;
  do begin
    read_start = cycle;
    reg_read(REG_STATUS, status);
    if (status[STATUS_BLACKLIST+req] == value) begin
      at = read_start;
      return;
    end
  end while (cycle - begin_cycle < limit);
endtask

// Blacklist interval lowered while a requester is listed
localparam int unsigned BL_CHANGE_REQ = 7;
localparam int unsigned BL_CHANGE_LONG = 5000;
localparam int unsigned BL_CHANGE_SHORT = 300;
localparam int unsigned BL_CHANGE_IDLE = 400;
localparam int unsigned BL_CHANGE_ROUNDS = 3;

// A STATUS read samples the list two cycles after it starts, and a clear reaches STATUS a cycle
// after it happens, so a clear is allowed these cycles past the interval
localparam int unsigned BL_CHANGE_SLACK = 8;

function automatic logic [31:0] blacklist_word(int unsigned threshold, int unsigned interval);
  return (32'(interval) << BLACKLIST_BL_INTERVAL) | (32'(threshold) << BLACKLIST_BL_THRESHOLD);
endfunction

task automatic test_bl_interval_change();
  line_t           bursts [2];
  longint unsigned since;
  longint unsigned idle_from;
  longint unsigned written;
  longint unsigned cleared;
  longint unsigned relisted;
  longint unsigned done;
  longint unsigned first_clear;
  longint unsigned worst_clear = 0;
  logic [31:0]     status;
  bit              reached = 0;

  watchdog_limit = 100_000;
  start();
  wait_recovered();

  // Lines of the two 4 KB bursts, written a line at a time by six requesters in turn so that
  // none takes a run of grants
  bursts[0] = make_line(0, 3, 100, 0);
  bursts[1] = make_line(1, 9, 200, 64);
  foreach (bursts[b])
    for (int unsigned i = 0; i < 64; i++)
      write_line(req_id(i % 6, i / 6 + 12 * b), bursts[b] + line_t'(i), random_data());
  wait_host_idle();

  // Listed from its first grant, then idle. With no grant in the idle cycles the listing can only
  // end, so STATUS polls show any clear there. A clear of the long interval may fall anywhere, so
  // the bursts go again until the idle cycles pass without one.
  for (int unsigned attempt = 0; attempt < 4 && !reached; attempt++) begin
    bit broken = 0;
    reg_write_taken(REG_BLACKLIST, blacklist_word(1, BL_CHANGE_LONG), "BLACKLIST interval 5000");
    u_axi.read(req_id(BL_CHANGE_REQ, 2 * attempt), line_addr(bursts[0]), 8'd63);
    u_axi.read(req_id(BL_CHANGE_REQ, 2 * attempt + 1), line_addr(bursts[1]), 8'd63);
    poll_listed(BL_CHANGE_REQ, 1, 3000, since);
    if (since == 0) begin
      fail("requester 7 not listed after its first grants at BL_THRESHOLD 1");
      return;
    end
    wait_quiet();
    idle_from = cycle;
    while (cycle - idle_from < BL_CHANGE_IDLE) begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_BLACKLIST+BL_CHANGE_REQ]) broken = 1;
    end
    if (broken) begin
      $display("[%0d] bl_interval_change: a clear of the long interval fell in attempt %0d",
               cycle, attempt);
      continue;
    end
    reached = 1;
  end
  if (!reached) begin
    fail("no attempt kept requester 7 listed through the bursts and the idle cycles");
    return;
  end
  $display("RESULT bl_interval_change: requester %0d listed without a break through the last %0d idle cycles when BL_INTERVAL %0d is written (first seen listed in cycle %0d)",
           BL_CHANGE_REQ, cycle - idle_from, BL_CHANGE_SHORT, since);

  // The new interval is in force from the write, so the list clears within it
  reg_write_taken(REG_BLACKLIST, blacklist_word(1, BL_CHANGE_SHORT), "BLACKLIST interval 300");
  written = cycle;
  reg_expect(REG_BLACKLIST, blacklist_word(1, BL_CHANGE_SHORT), 32'hFFFF_00FF,
             "BLACKLIST readback");
  poll_listed(BL_CHANGE_REQ, 0, BL_CHANGE_SHORT + BL_CHANGE_SLACK + 100, cleared);
  if (cleared == 0 || cleared > written + BL_CHANGE_SHORT + BL_CHANGE_SLACK) begin
    fail($sformatf(
         "requester 7 still listed %0d cycles after BL_INTERVAL %0d was written (cycle %0d)",
         (cleared == 0) ? cycle - written : cleared - written, BL_CHANGE_SHORT, written));
    return;
  end
  first_clear = cleared - written;

  // With no grant the list stays clear across two intervals
  poll_listed(BL_CHANGE_REQ, 1, 2 * BL_CHANGE_SHORT + 100, relisted);
  if (relisted != 0)
    fail($sformatf("requester 7 listed again in cycle %0d with no grant since the clear",
                   relisted));

  // Each later listing ends within one interval of the last grant
  for (int unsigned round = 0; round < BL_CHANGE_ROUNDS; round++) begin
    u_axi.read(req_id(BL_CHANGE_REQ, 10 + round), line_addr(bursts[round % 2]), 8'd63);
    poll_listed(BL_CHANGE_REQ, 1, 3000, since);
    if (since == 0) begin
      fail($sformatf("round %0d: requester 7 not listed after its grants", round));
      return;
    end
    wait_quiet();
    done = cycle;
    poll_listed(BL_CHANGE_REQ, 0, BL_CHANGE_SHORT + BL_CHANGE_SLACK + 100, cleared);
    if (cleared == 0 || cleared > done + BL_CHANGE_SHORT + BL_CHANGE_SLACK) begin
      fail($sformatf("round %0d: requester 7 still listed %0d cycles after its last read returned",
                     round, (cleared == 0) ? cycle - done : cleared - done));
      return;
    end
    if (cleared - done > worst_clear) worst_clear = cleared - done;
  end
  $display("RESULT bl_interval_change: list clear %0d cycles after the write, and at most %0d cycles after the last read returned in %0d later rounds (interval %0d, slack %0d)",
           first_clear, worst_clear, BL_CHANGE_ROUNDS, BL_CHANGE_SHORT, BL_CHANGE_SLACK);
  wait_host_idle();
  check_backdoor();
endtask

// Read age limit moved up and down under write drains of one rank. Each read is checked from its
// AR handshake to its RD against the read-wait bound B of Scheduling, with the largest
// RD_AGE_LIMIT in force during its wait.
localparam int unsigned AGE_READER = 2;
localparam int unsigned AGE_WRITER = 4;
localparam int unsigned AGE_POOL = 512;
localparam int unsigned AGE_PHASES = 5;
localparam int unsigned AGE_PHASE_RUN = 2000;

// Reads in flight, cycles between writes (0 keeps the AW channel full) and the longest pause
// between READ_AGE writes, per phase
localparam int unsigned AGE_DEPTH[AGE_PHASES] = '{10, 16, 16, 6, 12};
localparam int unsigned AGE_WRITE_GAP[AGE_PHASES] = '{0, 0, 12, 6, 25};
localparam int unsigned AGE_PAUSE[AGE_PHASES] = '{4, 4, 4, 2, 8};
localparam int unsigned AGE_LOW_TOP = 55;
localparam int unsigned AGE_HIGH_BOTTOM = 150;

// The AR handshake is at most this many cycles ahead of the read's arrival in the scheduler
localparam int unsigned AGE_FRONT = 8;

typedef struct {
  longint unsigned ar;
  int unsigned     ahead;
  int unsigned     limit_max;
} age_read_t;

bit              age_watch = 0;
int unsigned     age_limit = 256;
age_read_t       age_reads [line_t][$];
int unsigned     age_queued [RANKS][BANKS_PER_RANK];
int unsigned     age_checked = 0;
int unsigned     age_over = 0;
longint unsigned age_worst = 0;
longint unsigned age_worst_bound = 0;
longint          age_least_margin = 64'sh7FFF_FFFF_FFFF_FFFF;
int unsigned     age_w_base = 0;
int unsigned     age_wr_base = 0;

// Raises of the limit from low to high, and the reads overdue under the old limit at each
longint unsigned age_raise_cycle = 0;
int unsigned     age_raise_old = 0;
int unsigned     age_raise_new = 0;
int unsigned     age_raises = 0;
int unsigned     age_candidates = 0;
int unsigned     age_hits = 0;

function automatic int unsigned age_writes_queued();
  return (u_sb.w_count - age_w_base) - (wr_commands - age_wr_base);
endfunction

// B at BL_AGE_LIMIT 0 with no maintenance. The ports do not show the cycles in which a command
// waits for a DRAM timing rule, which B does not count, so each of its commands is allowed the
// longest such wait.
function automatic longint unsigned age_bound(int unsigned limit, int unsigned ahead);
  timing_t         t = timing_active;
  longint unsigned commands = 6 * ahead + 7;
  int unsigned     rule = t.rc;
  if (t.cwl + 4 + t.wr > rule) rule = t.cwl + 4 + t.wr;
  if (t.cwl + 4 + t.wtr_l > rule) rule = t.cwl + 4 + t.wtr_l;
  if (t.faw > rule) rule = t.faw;
  return AGE_FRONT + ((limit > 120) ? limit : 120) + 2 + (BANKS_PER_RANK + 4) * commands +
      commands * cycles_of(rule);
endfunction

always @(posedge clk) begin
  dram_loc_t       loc;
  line_t           line;
  age_read_t       read;
  longint unsigned waited;
  longint unsigned bound;
  int unsigned     written;
  if (rst_n && age_watch) begin
    // A READ_AGE write takes effect in the last cycle of its access phase
    if (psel && penable && pready && pwrite && !pslverr && paddr == REG_READ_AGE) begin
      written = pwdata & 32'hFFF;
      foreach (age_reads[l])
        foreach (age_reads[l][i])
          if (written > age_reads[l][i].limit_max) age_reads[l][i].limit_max = written;
      if (age_limit <= AGE_LOW_TOP && written >= AGE_HIGH_BOTTOM) begin
        age_raises++;
        age_raise_cycle = cycle;
        age_raise_old = age_limit;
        age_raise_new = written;
        foreach (age_reads[l])
          foreach (age_reads[l][i]) begin
            waited = cycle - age_reads[l][i].ar;
            if (waited > age_limit + AGE_FRONT && waited < written && age_writes_queued() != 0)
            begin
              age_candidates++;
              if (age_candidates <= 3)
                $display("RESULT read_age_change: READ_AGE raised from %0d to %0d in cycle %0d while a read of line 0x%07h had waited %0d cycles, %0d writes queued",
                         age_limit, written, cycle, l, waited, age_writes_queued());
            end
          end
      end
      age_limit = written;
    end

    // AR handshakes of the reader's one-line reads
    if (s_axi_arvalid && s_axi_arready && model.requester(s_axi_arid) == AGE_READER) begin
      line = line_t'(s_axi_araddr >> 6);
      loc  = line_to_loc(line);
      age_reads[line].push_back('{cycle, age_queued[loc.rank][loc.bank], age_limit});
      age_queued[loc.rank][loc.bank]++;
    end

    // RD of each read against its bound
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD) begin
      loc.rank = phy_cmd1_rank;
      loc.bank = phy_cmd1_bank;
      loc.row  = phy_cmd1_row;
      loc.col  = phy_cmd1_col;
      line = loc_to_line(loc);
      if (age_reads.exists(line) && age_reads[line].size() != 0) begin
        read = age_reads[line].pop_front();
        if (age_reads[line].size() == 0) age_reads.delete(line);
        if (age_queued[loc.rank][loc.bank] != 0) age_queued[loc.rank][loc.bank]--;
        waited = cycle - read.ar;
        bound  = age_bound(read.limit_max, read.ahead);
        age_checked++;
        if (waited > age_worst) begin
          age_worst = waited;
          age_worst_bound = bound;
        end
        if (longint'(bound) - longint'(waited) < age_least_margin)
          age_least_margin = longint'(bound) - longint'(waited);
        if (waited > bound) begin
          age_over++;
          fail($sformatf(
               "read of line 0x%07h (rank %0d bank %0d) took its RD %0d cycles after its AR handshake in cycle %0d, bound %0d at RD_AGE_LIMIT %0d with %0d reads ahead",
               line, loc.rank, loc.bank, waited, read.ar, bound, read.limit_max, read.ahead));
        end
        if (age_raise_cycle > read.ar && cycle - age_raise_cycle <= 4 &&
            waited - (cycle - age_raise_cycle) > age_raise_old + AGE_FRONT &&
            waited < age_raise_new && age_writes_queued() != 0)
          age_hits++;
      end
    end
  end
end

task automatic test_read_age_change();
  line_t           read_pool [$];
  line_t           write_pool [$];
  bit              in_read_pool [line_t];
  logic [31:0]     ctrl;
  bit              stop;
  int unsigned     drains_before;
  int unsigned     drains;
  int unsigned     age_writes = 0;

  watchdog_limit = 150_000;
  start();
  wait_recovered();

  // Maintenance off, so that the term M of the bound is zero
  set_refresh(0, 0, ref_postpone);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_RFM_ENABLE] = 1'b0;
  ctrl[CTRL_DRFM_ENABLE] = 1'b0;
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL with maintenance off");

  // Separate pools in rank 0, so that no read is forwarded from a queued write or waits for one
  random_lines(read_pool, AGE_POOL, 0);
  foreach (read_pool[i]) in_read_pool[read_pool[i]] = 1;
  while (write_pool.size() < AGE_POOL) begin
    line_t line = line_t'(rand32());
    if (line_to_loc(line).rank != 0 || in_read_pool.exists(line)) continue;
    write_pool.push_back(line);
  end
  foreach (read_pool[i]) begin
    throttle(4);
    write_line(req_id(AGE_WRITER + 1, i), read_pool[i], random_data());
  end
  wait_host_idle();

  // BL_AGE 0 leaves no read demoted, so B turns on RD_AGE_LIMIT alone
  reg_write_taken(REG_BL_AGE, 32'h0, "BL_AGE 0");
  reg_write_taken(REG_SCHED_WM, (32'd512 << 16) | (32'd1 << 8) | 32'd6, "SCHED_WM");
  reg_write_taken(REG_DRAIN_CFG,
                  (32'd8 << DRAIN_CFG_RD_MIN) | (32'd8 << DRAIN_CFG_WR_MIN) | 32'd1, "DRAIN_CFG");
  reg_field(REG_CNT_DRAIN, 0, 16, drains_before);
  age_limit = READ_AGE_RESET;
  age_w_base = u_sb.w_count;
  age_wr_base = wr_commands;
  age_watch = 1;

  for (int unsigned phase = 0; phase < AGE_PHASES; phase++) begin
    longint unsigned phase_begin = cycle;
    stop = 0;
    fork
      begin
        int unsigned next = phase * 4096;
        while (!stop) begin
          if (model.outstanding_reads_of(AGE_READER) + u_axi.ar_backlog() < AGE_DEPTH[phase])
          begin
            read_line(req_id(AGE_READER, next), read_pool[rand_below(read_pool.size())]);
            next++;
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        int unsigned next = phase * 4096;
        while (!stop) begin
          if (u_axi.aw_backlog() < 4) begin
            write_line(req_id(AGE_WRITER, next), write_pool[next%write_pool.size()],
                       random_data());
            next++;
            wait_cycles(AGE_WRITE_GAP[phase]);
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        wait_cycles(200);
        while (cycle - phase_begin < AGE_PHASE_RUN) begin
          int unsigned value = (age_writes % 2 == 0) ? 16 + rand_below(40) :
              150 + rand_below(3000);
          reg_write(REG_READ_AGE, value);
          age_writes++;
          wait_cycles(rand_below(AGE_PAUSE[phase] + 1));
        end
        stop = 1;
      end
    join
    $display("[%0d] read_age_change: phase %0d over, %0d RDs so far just after a raise", cycle,
             phase, age_hits);
  end

  wait_quiet(60_000);
  age_watch = 0;
  reg_write_taken(REG_READ_AGE, READ_AGE_RESET, "READ_AGE reset value");
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  drains -= drains_before;
  $display("RESULT read_age_change: %0d READ_AGE writes, %0d raises from %0d or less to %0d or more, %0d overdue reads found at a raise, %0d RDs within 4 cycles of a raise for reads overdue under the old limit with writes queued",
           age_writes, age_raises, AGE_LOW_TOP, AGE_HIGH_BOTTOM, age_candidates, age_hits);
  $display("RESULT read_age_change: %0d reads checked, worst wait %0d cycles from the AR handshake (bound %0d), least margin %0d, %0d over, %0d drains",
           age_checked, age_worst, age_worst_bound, age_least_margin, age_over, drains);
  if (drains == 0) fail("no write drain started, so the stimulus missed its purpose");
  if (age_hits == 0)
    fail("no read overdue under a low limit took its RD just after a raise, so the stimulus missed its case");
  if (age_checked == 0) fail("no read was matched to its RD");
  wait_host_idle();
  check_backdoor();
endtask

// Timing commit from a short row cycle to a long one while reads keep six banks busy. The COMMIT
// write comes one cycle later in each trial, so that in some trials an ACT chosen before the
// write issues in the write's own cycle.
localparam int unsigned TRC_TRIALS = 40;
localparam int unsigned TRC_DEPTH = 8;
localparam int unsigned TRC_ROWS = 64;
localparam int unsigned TRC_BANKS[6] = '{0, 5, 10, 15, 20, 25};

// ACTs of rank 0 from a few cycles before the COMMIT write's last access cycle to a few after it,
// each armed until the next ACT of its bank
localparam int TRC_NEAR = 3;

bit          trc_watch = 0;
longint      trc_write_cycle = -100;
longint      trc_recent_cycle[BANKS_PER_RANK];
longint      trc_recent_t[BANKS_PER_RANK];
bit          trc_armed[BANKS_PER_RANK];
longint      trc_armed_t[BANKS_PER_RANK];
int unsigned trc_slow_rc = 0;
int unsigned trc_near_write = 0;
int unsigned trc_in_write = 0;
int unsigned trc_across = 0;
longint      trc_gap_least = -1;

function automatic void trc_arm(int unsigned bank, longint act_cycle, longint t);
  trc_armed[bank] = 1;
  trc_armed_t[bank] = t;
  trc_near_write++;
  if (act_cycle == trc_write_cycle) trc_in_write++;
  $display("RESULT commit_trc_swap: ACT to rank 0 bank %0d in cycle %0d, %0d cycles from the last access cycle of the COMMIT write",
           bank, act_cycle, act_cycle - trc_write_cycle);
endfunction

always @(posedge clk) begin
  longint t;
  int unsigned bank;
  if (!trc_watch) begin
    foreach (trc_armed[b]) begin
      trc_armed[b] = 0;
      trc_recent_cycle[b] = -100;
    end
  end else if (rst_n) begin
    if (psel && penable && pready && pwrite && !pslverr && paddr == REG_COMMIT && pwdata[0]) begin
      trc_write_cycle = longint'(cycle);
      foreach (trc_recent_cycle[b])
        if (trc_recent_cycle[b] >= trc_write_cycle - TRC_NEAR)
          trc_arm(b, trc_recent_cycle[b], trc_recent_t[b]);
    end
    if (phy_cmd0_valid && phy_cmd0_cmd == CMD_ACT && phy_cmd0_rank == 0) begin
      bank = phy_cmd0_bank;
      t = longint'(cycle) * NCK_PER_CYCLE + longint'(phy_cmd0_phase);
      if (trc_armed[bank]) begin
        trc_armed[bank] = 0;
        if (trc_gap_least < 0 || t - trc_armed_t[bank] < trc_gap_least)
          trc_gap_least = t - trc_armed_t[bank];
        if (t - trc_armed_t[bank] < longint'(trc_slow_rc)) begin
          trc_across++;
          $display("RESULT commit_trc_swap: next ACT to bank %0d %0d nCK after it, below the new tRC of %0d",
                   bank, t - trc_armed_t[bank], trc_slow_rc);
        end
      end
      trc_recent_cycle[bank] = longint'(cycle);
      trc_recent_t[bank] = t;
      if (longint'(cycle) - trc_write_cycle <= TRC_NEAR && longint'(cycle) >= trc_write_cycle)
        trc_arm(bank, longint'(cycle), t);
    end
  end
end

function automatic line_t trc_line(int unsigned index);
  return make_line(0, TRC_BANKS[index%6], 16 + (index / 6) % TRC_ROWS, 0);
endfunction

task automatic test_commit_trc_swap();
  timing_t         fast = TIMING_DEFAULT;
  timing_t         slow = TIMING_DEFAULT;
  logic [31:0]     commit;
  logic            error;
  longint unsigned read_start;
  longint unsigned last_busy;
  longint unsigned written;

  watchdog_limit = 400_000;
  start();
  wait_recovered();
  fast.rc = 8'd47;
  fast.ras = 8'd38;
  fast.rp = 8'd8;
  slow.rc = 8'd133;
  slow.ras = 8'd90;
  slow.rp = 8'd39;
  trc_slow_rc = slow.rc;
  commit_timing(fast);

  for (int unsigned i = 0; i < 6 * TRC_ROWS; i++) begin
    throttle(4);
    write_line(req_id(1, i), trc_line(i), random_data());
  end
  wait_host_idle();
  trc_watch = 1;

  for (int unsigned trial = 0; trial < TRC_TRIALS; trial++) begin
    bit stop = 0;
    program_shadow(slow);
    fork
      begin
        int unsigned next = trial * 7;
        while (!stop) begin
          if (model.outstanding_reads() + u_axi.ar_backlog() < TRC_DEPTH) begin
            read_line(req_id(2, next), trc_line(next));
            next++;
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        wait_cycles(150 + trial);

        // The change opens before the write, so the DRAM model takes the smaller set for every
        // command from here until the swap window is known
        u_dram.begin_timing_change(slow);
        u_apb.write_err(REG_COMMIT, 32'h1, 4'hF, error);
        written = cycle;
        if (error) fail($sformatf("trial %0d: COMMIT refused with PSLVERR", trial));
        last_busy = written;
        do begin
          read_start = cycle;
          reg_read(REG_COMMIT, commit);
          if (commit[0]) last_busy = read_start;
          if (cycle - written > 20_000) begin
            fail($sformatf("trial %0d: COMMIT still reads 1 after 20000 cycles", trial));
            break;
          end
        end while (commit[0]);
        u_dram.end_timing_change(longint'(last_busy) - 1);
        timing_active = slow;
        wait_cycles(300);
        stop = 1;
      end
    join
    wait_quiet();
    commit_timing(fast);
  end
  trc_watch = 0;

  $display("RESULT commit_trc_swap: %0d trials, %0d ACTs within %0d cycles of the last access cycle of a COMMIT write (%0d in it), %0d of them followed by the bank's next ACT below the new tRC of %0d nCK (least gap %0d nCK, old tRC %0d)",
           TRC_TRIALS, trc_near_write, TRC_NEAR, trc_in_write, trc_across, slow.rc,
           trc_gap_least, fast.rc);
  if (trc_across == 0)
    fail("no ACT near a COMMIT write was followed by one below the new tRC, so the stimulus missed its case");
  wait_host_idle();
  check_backdoor();
endtask
