// Programming limits, refused writes and the postponement bound at the edge of the limits

// Postponement limit of the interface specification (Timing commit, Programming limits), in nCK
function automatic int unsigned limit_max(int unsigned a, int unsigned b);
  return (a > b) ? a : b;
endfunction

function automatic int unsigned limit_t_step(timing_t t);
  int unsigned t_pair = limit_max(t.ccd_l, t.rtw) + limit_max(t.ccd_l, t.cwl + BURST_NCK + t.wtr_l);
  int unsigned cas_gap = (t.cl > t.cwl) ? t.cl - t.cwl : t.cwl - t.cl;
  int unsigned t_other = limit_max(t.rtw, BURST_NCK + t.rank_turn + cas_gap);
  return t_pair + 2 * (t_other + NCK_PER_CYCLE);
endfunction

function automatic int unsigned limit_t_close(timing_t t, int unsigned hits);
  int unsigned tail = limit_max(t.rtp, t.cwl + BURST_NCK + t.wr);
  return limit_max(t.ras, t.rcd + 16 * (hits + 1) * limit_t_step(t) + tail) + t.rp + 256;
endfunction

function automatic int unsigned limit_t_ref(timing_t t, bit same_bank);
  return same_bank ? 4 * t.rfcsb : t.rfc;
endfunction

function automatic bit limit_postpone_ok(timing_t t, int unsigned postpone, int unsigned hits,
                                         bit same_bank, bit enable = 1);
  longint intervals = (postpone > 1) ? postpone : 1;
  if (!enable) return 1;
  return intervals * t.refi > longint'(limit_t_close(t, hits) + limit_t_ref(t, same_bank));
endfunction

function automatic bit limit_commit_ok(timing_t t, bit enable = 1);
  if (!enable) return 1;
  return 4 * commit_limit_of(t) < t.refi;
endfunction

function automatic bit limits_ok(timing_t t, int unsigned postpone, int unsigned hits, bit same_bank,
                                 bit enable = 1);
  return limit_commit_ok(t, enable) && limit_postpone_ok(t, postpone, hits, same_bank, enable);
endfunction

// Smallest tREFI inside both limits for the rest of the set
function automatic int unsigned limit_least_refi(timing_t t, int unsigned postpone,
                                                 int unsigned hits, bit same_bank);
  int unsigned intervals = (postpone > 1) ? postpone : 1;
  int unsigned need = limit_t_close(t, hits) + limit_t_ref(t, same_bank);
  return limit_max(4 * commit_limit_of(t) + 1, need / intervals + 1);
endfunction

// Largest MAINT_HIT inside the postponement limit, or -1 if even 0 breaks it
function automatic int limit_most_hits(timing_t t, int unsigned postpone, bit same_bank);
  int most = -1;
  for (int unsigned hits = 0; hits < 256; hits++)
    if (limit_postpone_ok(t, postpone, hits, same_bank)) most = hits;
  return most;
endfunction

function automatic string limit_text(timing_t t, int unsigned postpone, int unsigned hits,
                                     bit same_bank);
  return $sformatf("tREFI %0d nCK, POSTPONE %0d, MAINT_HIT %0d, %s mode: T_commit %0d cycles (%0d nCK), t_close %0d + t_ref %0d nCK",
                   t.refi, postpone, hits, same_bank ? "same-bank" : "all-bank",
                   commit_limit_of(t), 4 * commit_limit_of(t), limit_t_close(t, hits),
                   limit_t_ref(t, same_bank));
endfunction

// MAINT_HIT down to the largest value that the postponement limit accepts for a set, where the
// value in force breaks it
task automatic limit_fit_hits(timing_t t, int unsigned postpone, bit same_bank, string name);
  int most = limit_most_hits(t, postpone, same_bank);
  if (limit_postpone_ok(t, postpone, maint_hit, same_bank)) return;
  if (most < 0) begin
    fail($sformatf("%s: bench fault, %s lies outside the postponement limit at every MAINT_HIT", name,
                   limit_text(t, postpone, 0, same_bank)));
    return;
  end
  $display("%s: MAINT_HIT %0d for %s", name, most, limit_text(t, postpone, most, same_bank));
  set_maint_hit(most);
endtask

// Maintenance times of the short-interval tests (tRFC and tRFM 40, tRFCsb 16, tDRFM 40 nCK)
localparam int unsigned LIMIT_SHORT_RFC = 40;
localparam int unsigned LIMIT_SHORT_RFCSB = 16;
localparam int unsigned LIMIT_SHORT_MAINT = 40;

function automatic timing_t limit_short_timing(int unsigned refi);
  timing_t t = TIMING_DEFAULT;
  t.rfc = 12'(LIMIT_SHORT_RFC);
  t.rfcsb = 12'(LIMIT_SHORT_RFCSB);
  t.rfm = 12'(LIMIT_SHORT_MAINT);
  t.drfm = 12'(LIMIT_SHORT_MAINT);
  t.refi = 16'(refi);
  return t;
endfunction

// Every register that software can read back, as a snapshot
typedef logic [31:0] reg_snapshot_t[logic [11:0]];

localparam int unsigned LIMIT_SNAPSHOT_COUNT = 21;
localparam logic [11:0] LIMIT_SNAPSHOT_REGS[LIMIT_SNAPSHOT_COUNT] = '{
    REG_CTRL, REG_INT_ENABLE, REG_HOST_CFG, REG_SCHED_WM, REG_BLACKLIST, REG_DRAIN_CFG,
    REG_REF_CFG, REG_RAA_CFG, REG_DRFM_CFG, REG_SAMPLER_PROB, REG_SEED_A, REG_SEED_B,
    REG_READ_AGE, REG_HIT_LIMIT, REG_PATROL_INTERVAL, REG_BUCKET_CFG, REG_BUCKET_LEAK, REG_MARK,
    REG_POST_LEVEL, REG_BL_AGE, REG_ID};

task automatic limit_snapshot(output reg_snapshot_t snapshot, input bit with_status = 0);
  logic [31:0] data;
  snapshot.delete();
  foreach (LIMIT_SNAPSHOT_REGS[i]) begin
    reg_read(LIMIT_SNAPSHOT_REGS[i], data);
    snapshot[LIMIT_SNAPSHOT_REGS[i]] = data;
  end
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    reg_read(REG_T_BASE + 12'(4 * i), data);
    snapshot[REG_T_BASE+12'(4*i)] = data;
    reg_read(REG_A_BASE + 12'(4 * i), data);
    snapshot[REG_A_BASE+12'(4*i)] = data;
  end
  if (with_status) begin
    reg_read(REG_STATUS, data);
    snapshot[REG_STATUS] = data & STATUS_MASK;
    for (logic [11:0] offset = REG_CNT_CORRECTED; offset <= REG_CNT_BUBBLE; offset += 12'h4) begin
      if (offset == REG_CNT_CLEAR) continue;
      reg_read(offset, data);
      snapshot[offset] = data;
    end
  end
endtask

function automatic string limit_snapshot_diff(reg_snapshot_t prior, reg_snapshot_t after);
  foreach (prior[offset])
    if (!after.exists(offset) || after[offset] !== prior[offset])
      return $sformatf("offset 0x%03h reads 0x%08h, was 0x%08h", offset,
                       after.exists(offset) ? after[offset] : 32'hx, prior[offset]);
  return "";
endfunction

// One write that must be refused: PSLVERR, and every register reads as before
task automatic limit_expect_refused(logic [11:0] offset, logic [31:0] data, logic [3:0] strb,
                                    string what);
  reg_snapshot_t prior;
  reg_snapshot_t after;
  logic          error;
  string         diff;
  limit_snapshot(prior);
  u_apb.write_err(offset, data, strb, error);
  limit_snapshot(after);
  diff = limit_snapshot_diff(prior, after);
  $display("[%0d] refused write, %s: PSLVERR %0d after %0d wait states%s", cycle, what, error,
           u_apb.last_waits, (diff == "") ? ", registers unchanged" : {", ", diff});
  if (!error) fail($sformatf("%s: write of 0x%08h to offset 0x%03h taken without PSLVERR", what, data, offset));
  if (diff != "") fail($sformatf("%s: refused write changed a register, %s", what, diff));
endtask

// A COMMIT of a set outside the limits. The shadow set is written first and taken, and the
// COMMIT write must be refused with COMMIT still at 0 and the active set as it was.
task automatic limit_commit_refused(timing_t timing, string what);
  logic [31:0] commit;
  program_shadow(timing);
  limit_expect_refused(REG_COMMIT, 32'h1, 4'hF, what);
  reg_read(REG_COMMIT, commit);
  if (commit[0]) fail($sformatf("%s: COMMIT reads 1 after a refused COMMIT write", what));
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(timing_active, index), timing_mask(index),
               {what, ": active set after the refused COMMIT"});
  end
endtask

// Set of design review R104: tREFI 700 nCK at POSTPONE 1 with the reset MAINT_HIT
localparam int unsigned CLOSE_R104_REFI = 700;
localparam int unsigned CLOSE_R104_POSTPONE = 1;
localparam int unsigned CLOSE_INTERVALS = 30;
localparam int unsigned CLOSE_HOT_LINES = 16;
localparam int unsigned CLOSE_BURST_LINES = 16;
localparam int unsigned BUBBLE_POSTPONE = 2;
localparam int unsigned BUBBLE_HITS = 8;
localparam int unsigned BUBBLE_FWD_WAIT = 1;

// Time from each tick to the refresh that pays it, per rank, from the model's owed count at
// the falling edge. The longest is reported against t_close + t_ref.
bit              close_monitor = 0;
longint          close_owed [RANKS];
longint unsigned close_due  [RANKS][$];
longint unsigned close_longest [RANKS];

// Column commands per rank while the close traffic runs
int unsigned     close_columns [RANKS];
longint unsigned close_cycles;

always @(negedge clk)
  if (close_monitor && !bound_stop && rst_n === 1'b1) begin
    close_cycles++;
    if (phy_cmd1_valid === 1'b1 && cmd_e'(phy_cmd1_cmd) inside {CMD_RD, CMD_WR})
      close_columns[phy_cmd1_rank]++;
  end

always @(negedge clk) begin
  if (close_monitor && rst_n === 1'b1)
    for (int unsigned r = 0; r < RANKS; r++) begin
      longint owed;
      owed = u_dram.owed_refreshes(r);
      while (owed > close_owed[r]) begin
        close_due[r].push_back(cycle);
        close_owed[r]++;
      end
      while (owed < close_owed[r] && close_due[r].size() != 0) begin
        longint unsigned waited;
        waited = cycle - close_due[r].pop_front();
        if (waited > close_longest[r]) close_longest[r] = waited;
        close_owed[r]--;
      end
      close_owed[r] = owed;
    end
end

function automatic void close_monitor_start();
  for (int unsigned r = 0; r < RANKS; r++) begin
    close_owed[r] = u_dram.owed_refreshes(r);
    close_due[r].delete();
    for (longint i = 0; i < close_owed[r]; i++) close_due[r].push_back(cycle);
    close_longest[r] = 0;
    close_columns[r] = 0;
  end
  close_cycles = 0;
  close_monitor = 1;
endfunction

// One row in every bank of the rank, its first CLOSE_HOT_LINES lines hot, so that INCR bursts
// from a hot line are row hits and every bank has hits queued when its refresh falls due
function automatic void close_hot_rows(int unsigned rank);
  hot_lines.delete();
  for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
    int unsigned row = 64 + rand_below(60_000);
    for (int unsigned l = 0; l < CLOSE_HOT_LINES; l++) hot_lines.push_back(make_line(rank, b, row, l));
  end
endfunction

function automatic traffic_t close_traffic();
  traffic_t traffic = default_traffic();
  traffic.hot_pct = 75;
  traffic.write_pct = 40;
  traffic.partial_pct = 5;
  traffic.wrap_pct = 0;
  traffic.max_len = 8;
  traffic.backlog = 12;
  return traffic;
endfunction

// Reads of 16-line bursts to the other rank, so that the shared column slot stays busy
task automatic close_other_rank(int unsigned rank);
  int unsigned n = 0;
  while (!bound_stop) begin
    line_t line;
    do line = line_t'(rand32()) & ~line_t'(CLOSE_BURST_LINES - 1); while (line_to_loc(line).rank != rank);
    while (!bound_stop && (model.outstanding_reads_of(6) >= 48 || u_axi.ar_backlog() > 6)) @(posedge clk);
    if (!bound_stop) u_axi.read(8'(8'h40 + (n % 4) * 8 + 6), line_addr(line), 8'(CLOSE_BURST_LINES - 1));
    n++;
  end
endtask

// A write of a line and at once a read of it, so that the read forwards from the write's slot
task automatic close_forwards(int unsigned rank, output int unsigned pairs);
  pairs = 0;
  while (!bound_stop) begin
    line_t line = hot_lines[rand_below(hot_lines.size())] | line_t'(CLOSE_HOT_LINES + rand_below(32));
    throttle(6);
    if (bound_stop) break;
    write_line(8'h25, line, random_data());
    read_line(8'h2D, line);
    pairs++;
    wait_cycles(rand_below(6));
  end
endtask

task automatic close_run(string name, int unsigned traffic_rank, bit forwards,
                         output int unsigned pairs);
  traffic_t    traffic = close_traffic();
  int unsigned first;
  close_hot_rows(traffic_rank);
  bound_reset_counts();
  bound_monitor = 1;
  close_monitor_start();
  bound_stop = 0;
  pairs = 0;
  fork
    bound_traffic(traffic);
    close_other_rank(RANKS - 1 - traffic_rank);
    bound_poll_status();
    if (forwards) close_forwards(traffic_rank, pairs);
    begin
      first = bound_ticks;
      while (bound_ticks < first + CLOSE_INTERVALS) bound_wait_tick();
      bound_stop = 1;
    end
  join
  wait_quiet(100_000);
  bound_monitor = 0;
  close_monitor = 0;
endtask

function automatic string close_result(int unsigned refi);
  return $sformatf("most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads, longest tick to refresh %0d and %0d nCK, %0d ticks of %0d nCK, %0d and %0d ACT, %0d and %0d REFab, %0d and %0d column commands in %0d cycles",
                   bound_most[0], bound_most[1], bound_status_most[0], bound_status_most[1],
                   bound_status_reads, close_longest[0] * NCK_PER_CYCLE,
                   close_longest[1] * NCK_PER_CYCLE, bound_ticks, refi, bound_acts[0],
                   bound_acts[1], bound_refab[0], bound_refab[1], close_columns[0],
                   close_columns[1], close_cycles);
endfunction

// Design review R104. The set of the review row lies outside the postponement limit. We run
// the nearest accepted set under hits to every bank of one rank and bursts to the other. With
// keep_hits the set keeps MAINT_HIT 4 and POSTPONE 1 and takes the smallest tREFI the limits
// admit, and then the COMMIT of the review set and one a nCK below that tREFI must be refused.
// Without it, MAINT_HIT goes to 0 first and the set keeps tREFI 700 nCK at the reset POSTPONE
// of 4, and then a write of MAINT_HIT 4 and one of POSTPONE 1 must be refused. The refusals
// come last, so a register block without the check still runs the traffic.
task automatic test_refresh_bound_close(bit keep_hits, string name);
  timing_t     review = limit_short_timing(CLOSE_R104_REFI);
  timing_t     timing;
  int unsigned rank = rand_below(RANKS);
  int unsigned unused;
  logic [31:0] hit_limit;

  start();
  set_refresh(1, 0, CLOSE_R104_POSTPONE);
  $display("%s: review set %s, inside the limits %0d", name,
           limit_text(review, ref_postpone, maint_hit, 0), limits_ok(review, ref_postpone, maint_hit, 0));
  if (limits_ok(review, ref_postpone, maint_hit, 0))
    fail($sformatf("%s: bench fault, the review set lies inside the limits", name));
  if (keep_hits) begin
    timing = limit_short_timing(limit_least_refi(review, ref_postpone, maint_hit, 0));
  end else begin
    set_maint_hit(0);
    set_refresh(1, 0, REF_CFG_POSTPONE_RESET);
    timing = review;
  end
  $display("%s: nearest accepted set %s", name, limit_text(timing, ref_postpone, maint_hit, 0));
  if (!limits_ok(timing, ref_postpone, maint_hit, 0))
    fail($sformatf("%s: bench fault, the nearest set lies outside the limits", name));
  commit_timing(timing);
  watchdog_limit = cycle + (CLOSE_INTERVALS + 10) * timing.refi / NCK_PER_CYCLE + 200_000;

  close_run(name, rank, 0, unused);
  $display("RESULT %s: rank %0d with hits in every bank, %s, t_close + t_ref %0d nCK, %s",
           name, rank, limit_text(timing, ref_postpone, maint_hit, 0),
           limit_t_close(timing, maint_hit) + limit_t_ref(timing, 0), close_result(timing.refi));
  bound_check_most(name);

  // A burst needs one ACT for 16 column commands, and the column slot carries one command a
  // cycle, so at tREFI 700 nCK (175 cycles) the burst rank cannot take 20 ACTs an interval.
  // Its streaming requester can also be blacklisted and miss the slot for a whole interval.
  // Without keep_hits the burst rank must instead take at least one burst of column commands
  // for every two tick intervals. The hit rank reopens its rows after every
  // refresh in both variants.
  for (int unsigned r = 0; r < RANKS; r++)
    if ((keep_hits || r == rank) && bound_acts[r] < 20 * CLOSE_INTERVALS)
      fail($sformatf("%s: only %0d ACT to rank %0d, so the traffic missed its purpose", name, bound_acts[r], r));
  if (!keep_hits && close_columns[RANKS-1-rank] < CLOSE_BURST_LINES * CLOSE_INTERVALS / 2)
    fail($sformatf("%s: only %0d column commands to burst rank %0d in %0d cycles, so the traffic missed its purpose",
                   name, close_columns[RANKS-1-rank], RANKS - 1 - rank, close_cycles));
  wait_host_idle();
  check_backdoor();

  if (keep_hits) begin
    limit_commit_refused(review, {name, ": COMMIT of the review set"});
    timing.refi = timing.refi - 16'd1;
    limit_commit_refused(timing, {name, ": COMMIT one nCK below the smallest tREFI"});
  end else begin
    reg_read(REG_HIT_LIMIT, hit_limit);
    hit_limit[HIT_LIMIT_MAINT_HIT+:8] = 8'd4;
    limit_expect_refused(REG_HIT_LIMIT, hit_limit, 4'hF, {name, ": MAINT_HIT 4 at tREFI 700 nCK"});
    limit_expect_refused(REG_REF_CFG, CLOSE_R104_POSTPONE, 4'hF, {name, ": POSTPONE 1 at tREFI 700 nCK"});
  end
endtask

// Design review R126. MAINT_HIT is the largest that the postponement limit accepts at POSTPONE 2,
// and one more is refused at the end. One rank drains hits in every bank while the other keeps the column slot
// busy, forward copies wait FWD_WAIT 1 and take bubbles, and write drains start and end as the
// banks close.
task automatic test_refresh_bound_bubbles();
  timing_t     timing = limit_short_timing(0);
  int unsigned rank = rand_below(RANKS);
  int unsigned bubbles;
  int unsigned drains;
  int unsigned pairs;
  int          most;
  logic [31:0] host_cfg;
  logic [31:0] hit_limit;

  timing.refi = 16'(limit_least_refi(timing, BUBBLE_POSTPONE, BUBBLE_HITS, 0));
  most = limit_most_hits(timing, BUBBLE_POSTPONE, 0);
  $display("refresh_bound_bubbles: %s, largest MAINT_HIT accepted %0d",
           limit_text(timing, BUBBLE_POSTPONE, BUBBLE_HITS, 0), most);
  if (most != BUBBLE_HITS) fail($sformatf("bench fault, the largest MAINT_HIT accepted is %0d", most));

  start();
  commit_timing(timing);
  set_maint_hit(BUBBLE_HITS);
  set_refresh(1, 0, BUBBLE_POSTPONE);
  reg_read(REG_HOST_CFG, host_cfg);
  host_cfg[31:24] = 8'(BUBBLE_FWD_WAIT);
  reg_write(REG_HOST_CFG, host_cfg);
  reg_write(REG_CNT_CLEAR, 32'h0);
  watchdog_limit = cycle + (CLOSE_INTERVALS + 10) * timing.refi / NCK_PER_CYCLE + 200_000;

  close_run("refresh_bound_bubbles", rank, 1, pairs);
  reg_field(REG_CNT_BUBBLE, 0, 16, bubbles);
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  $display("RESULT refresh_bound_bubbles: rank %0d with hits in every bank, %s, %0d write and read pairs of one line, %0d column bubbles, %0d drains, %s",
           rank, limit_text(timing, ref_postpone, maint_hit, 0), pairs, bubbles, drains,
           close_result(timing.refi));
  bound_check_most("refresh_bound_bubbles");
  if (bubbles == 0 || drains == 0)
    fail($sformatf("%0d bubbles and %0d drains, so the traffic missed its purpose", bubbles, drains));
  for (int unsigned r = 0; r < RANKS; r++)
    if (bound_acts[r] < 20 * CLOSE_INTERVALS)
      fail($sformatf("only %0d ACT to rank %0d, so the traffic missed its purpose", bound_acts[r], r));
  wait_host_idle();
  check_backdoor();
  reg_read(REG_HIT_LIMIT, hit_limit);
  hit_limit[HIT_LIMIT_MAINT_HIT+:8] = 8'(BUBBLE_HITS + 1);
  limit_expect_refused(REG_HIT_LIMIT, hit_limit, 4'hF, "refresh_bound_bubbles: MAINT_HIT one above the largest");
endtask

// Refused writes and the schedule. The same seeded traffic runs twice from a power-up reset,
// the second time with every kind of refused write placed between the bench's own register
// accesses, and the two PHY command streams must match cycle by cycle. Every register access
// starts at a fixed offset from the rise of phy_init_done in both runs, and the reads that
// check a refused write are made in both, so the refused writes are the one difference. Every
// line that the traffic touches is written first, so both runs read clean lines only.
localparam int unsigned SCHEDULE_ROWS = 8;
localparam int unsigned SCHEDULE_SLOT = 600;
localparam int unsigned SCHEDULE_END = 24_000;

bit schedule_stop = 0;

task automatic schedule_at(longint unsigned base, int unsigned offset, string what);
  if (cycle > base + offset)
    fail($sformatf("bench fault: %s due at offset %0d, reached at %0d", what, offset, cycle - base));
  while (cycle < base + offset) @(posedge clk);
endtask

// A write that the second run makes and the first run does not, with the same reads around it
task automatic schedule_refused(bit refused, logic [11:0] offset, logic [31:0] data, string what);
  reg_snapshot_t prior;
  reg_snapshot_t after;
  logic          error;
  string         diff;
  limit_snapshot(prior);
  if (refused) begin
    u_apb.write_err(offset, data, 4'hF, error);
    if (!error) fail($sformatf("%s: write of 0x%08h to offset 0x%03h taken without PSLVERR", what, data, offset));
  end
  limit_snapshot(after);
  diff = limit_snapshot_diff(prior, after);
  if (diff != "") fail($sformatf("%s: %s", what, diff));
endtask

task automatic schedule_traffic(longint unsigned base);
  traffic_t traffic = default_traffic();
  traffic.hot_pct = 100;
  traffic.backlog = 8;
  while (cycle < base + SCHEDULE_END) begin
    throttle(traffic.backlog);
    if (cycle < base + SCHEDULE_END) random_request(traffic);
    if (rand_pct(20)) wait_cycles(rand_below(8));
  end
endtask

task automatic schedule_run(bit refused, output cmd_entry_t log[$], output reg_snapshot_t final_regs,
                            output longint unsigned base);
  timing_t     edge_set = limit_short_timing(0);
  timing_t     commit_only;
  timing_t     postpone_only;
  logic [31:0] ctrl;
  logic [31:0] hit_limit;
  logic [31:0] commit;
  int unsigned slot = 1;
  int unsigned refab;
  longint unsigned refab_cycle;

  // Power-up with the register reset values, and the traffic generator from the test's seed
  timing_active = TIMING_DEFAULT;
  ref_postpone = REF_CFG_POSTPONE_RESET;
  ref_same_bank = 0;
  ref_enable = 1;
  maint_hit = 4;
  fork
    cold_start();
    begin
      wait (rst_n === 1'b0);
      @(posedge clk);
      u_dram.power_on();
    end
  join
  base = init_cycle;
  rand_seed(seed);
  cmd_log.delete();
  log_enable = 1;

  // tREFI at the edge of the postponement limit at POSTPONE 4 and MAINT_HIT 4, so a lower
  // POSTPONE, a higher MAINT_HIT and same-bank mode would each break it
  edge_set.refi = 16'(limit_least_refi(edge_set, 4, 4, 0));
  commit_only = TIMING_DEFAULT;
  commit_only.refi = 16'(4 * commit_limit_of(commit_only));
  postpone_only = edge_set;
  postpone_only.refi = edge_set.refi - 16'd1;
  if (refused)
    $display("refused_write_schedule: edge set %s; commit-limit set %s; postponement-limit set %s",
             limit_text(edge_set, 4, 4, 0), limit_text(commit_only, 4, 4, 0),
             limit_text(postpone_only, 4, 4, 0));

  fork
    schedule_traffic(base);
    begin
      // Writes refused during a commit, which starts just after a REFab so that tRFC keeps it
      // going past the last of them
      reg_read(REG_CTRL, ctrl);
      reg_read(REG_HIT_LIMIT, hit_limit);
      schedule_at(base, 2000, "commit");
      refab = u_dram.cnt_refab;
      wait (u_dram.cnt_refab != refab);
      @(posedge clk);
      refab_cycle = cycle;
      reg_write_taken(REG_COMMIT, 32'h1, "COMMIT of the active set");
      if (refused) begin
        logic error;
        u_apb.write_err(REG_T_BASE + T_REFI, 32'(TIMING_DEFAULT.refi - 4), 4'hF, error);
        if (!error) fail("no PSLVERR writing T_REFI during a commit");
        u_apb.write_err(REG_REF_CFG, 32'd5, 4'hF, error);
        if (!error) fail("no PSLVERR writing REF_CFG during a commit");
        u_apb.write_err(REG_HIT_LIMIT, hit_limit ^ 32'h0000_0100, 4'hF, error);
        if (!error) fail("no PSLVERR writing HIT_LIMIT during a commit");
        u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_REF_SAME_BANK), 4'hF, error);
        if (!error) fail("no PSLVERR changing CTRL.REF_SAME_BANK during a commit");
        u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_REF_ENABLE), 4'hF, error);
        if (!error) fail("no PSLVERR changing CTRL.REF_ENABLE during a commit");
        u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_RFM_ENABLE), 4'hF, error);
        if (!error) fail("no PSLVERR changing CTRL.RFM_ENABLE during a commit");
      end
      schedule_at(refab_cycle, 160, "COMMIT read");
      reg_read(REG_COMMIT, commit);
      if (refused && !commit[0])
        $display("refused_write_schedule: COMMIT reads 0 after the refused writes of the commit");
      do reg_read(REG_COMMIT, commit); while (commit[0]);

      // The set at the edge, then writes that would break one limit each
      schedule_at(base, 5000, "edge set");
      commit_timing(edge_set);
      reg_read(REG_CTRL, ctrl);
      reg_read(REG_HIT_LIMIT, hit_limit);
      slot = 12;
      schedule_at(base, slot++ * SCHEDULE_SLOT, "REF_CFG");
      schedule_refused(refused, REG_REF_CFG, 32'd1, "REF_CFG.POSTPONE 1");
      schedule_at(base, slot++ * SCHEDULE_SLOT, "HIT_LIMIT");
      schedule_refused(refused, REG_HIT_LIMIT, hit_limit + 32'h0000_0100, "HIT_LIMIT.MAINT_HIT 5");
      schedule_at(base, slot++ * SCHEDULE_SLOT, "CTRL.REF_SAME_BANK");
      schedule_refused(refused, REG_CTRL, ctrl | (32'h1 << CTRL_REF_SAME_BANK), "CTRL.REF_SAME_BANK 1");

      // COMMIT of a shadow set outside one limit, then the shadow set back to the active one
      schedule_at(base, slot++ * SCHEDULE_SLOT, "commit-limit set");
      program_shadow(commit_only);
      schedule_refused(refused, REG_COMMIT, 32'h1, "COMMIT outside the commit limit alone");
      program_shadow(edge_set);
      schedule_at(base, slot++ * SCHEDULE_SLOT, "postponement-limit set");
      program_shadow(postpone_only);
      schedule_refused(refused, REG_COMMIT, 32'h1, "COMMIT outside the postponement limit alone");
      program_shadow(edge_set);

      // With refresh off every value is taken, and the write that turns it on is checked
      schedule_at(base, slot++ * SCHEDULE_SLOT, "refresh off");
      reg_write_taken(REG_CTRL, ctrl & ~(32'h1 << CTRL_REF_ENABLE), "CTRL.REF_ENABLE 0");
      u_dram.set_refresh(0, 0, ref_postpone);
      reg_write_taken(REG_REF_CFG, 32'd1, "REF_CFG.POSTPONE 1 with refresh off");
      schedule_refused(refused, REG_CTRL, ctrl, "CTRL.REF_ENABLE 1 at POSTPONE 1");

      // The refresh timer starts again at the write that sets REF_ENABLE, so that write waits
      // for a slot of its own and comes in the same cycle in both runs
      schedule_at(base, slot++ * SCHEDULE_SLOT, "refresh on");
      reg_write_taken(REG_REF_CFG, 32'd4, "REF_CFG.POSTPONE 4 with refresh off");
      reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_ENABLE 1 at POSTPONE 4");
      u_dram.set_refresh(1, 0, ref_postpone);
    end
  join

  log_enable = 0;
  schedule_at(base, SCHEDULE_END + 6000, "end");
  limit_snapshot(final_regs, 1);
  log = cmd_log;
  wait_host_idle();
endtask

task automatic test_refused_write_schedule();
  cmd_entry_t      first[$];
  cmd_entry_t      second[$];
  reg_snapshot_t   first_regs;
  reg_snapshot_t   second_regs;
  longint unsigned first_base;
  longint unsigned second_base;
  int unsigned     rows_done = 0;
  string           diff;
  bit              reference_only = $test$plusargs("SCHEDULE_NO_REFUSED");

  watchdog_limit = 4 * (SCHEDULE_END + 6000) + 200_000;

  // Every line of a few rows of each rank written once, in 64-line bursts
  start();
  make_hot_set(SCHEDULE_ROWS, 4);
  foreach (hot_lines[i]) begin
    line_t row_base = hot_lines[i] & ~line_t'(127);
    if (i % 4 != 0) continue;
    for (int unsigned half = 0; half < 2; half++) begin
      data_t data_list[$];
      strb_t strb_list[$];
      for (int unsigned n = 0; n < 64; n++) begin
        data_list.push_back(random_data());
        strb_list.push_back(STRB_FULL);
      end
      u_axi.write(8'h11, line_addr(row_base + line_t'(64 * half)), 8'd63, BURST_INCR, data_list, strb_list);
    end
    rows_done++;
  end
  wait_host_idle();

  schedule_run(0, first, first_regs, first_base);
  schedule_run(!reference_only, second, second_regs, second_base);

  diff = "";
  for (int unsigned i = 0; i < first.size() || i < second.size(); i++) begin
    if (i >= first.size() || i >= second.size()) begin
      diff = $sformatf("the first run has %0d commands and the second %0d", first.size(), second.size());
      break;
    end
    if (first[i].cycle - first_base != second[i].cycle - second_base || first[i].cmd != second[i].cmd ||
        first[i].rank != second[i].rank || first[i].bank != second[i].bank ||
        first[i].row != second[i].row || first[i].col != second[i].col || first[i].ap != second[i].ap) begin
      diff = $sformatf("command %0d differs: %s rank %0d bank %0d row 0x%04h col %0d at offset %0d in the first run, %s rank %0d bank %0d row 0x%04h col %0d at offset %0d in the second",
                       i, first[i].cmd.name(), first[i].rank, first[i].bank, first[i].row, first[i].col,
                       first[i].cycle - first_base, second[i].cmd.name(), second[i].rank,
                       second[i].bank, second[i].row, second[i].col, second[i].cycle - second_base);
      break;
    end
  end
  $display("RESULT refused_write_schedule: %0d rows written first, %0d and %0d commands, %s; registers at the end %s",
           rows_done, first.size(), second.size(), (diff == "") ? "the same in every cycle" : diff,
           (limit_snapshot_diff(first_regs, second_regs) == "") ? "the same" : limit_snapshot_diff(first_regs, second_regs));
  if (first.size() < 1000) fail($sformatf("only %0d commands in the first run, so the traffic missed its purpose", first.size()));
  if (diff != "") fail(diff);
  diff = limit_snapshot_diff(first_regs, second_regs);
  if (diff != "") fail($sformatf("registers differ at the end of the second run: %s", diff));
  wait_host_idle();
  check_backdoor();
endtask
