// Postponement bound at the least tREFI that the postponement limit accepts, under closing traffic

localparam int unsigned EDGE_TICKS = 20;
localparam int unsigned EDGE_POSTPONE = 0;
localparam int unsigned EDGE_READERS = 3;
localparam int unsigned EDGE_WRITER = 3;
localparam int unsigned EDGE_STREAMER = 4;
localparam int unsigned EDGE_FORWARDER = 5;
localparam int unsigned EDGE_STREAM_LINES = 16;
localparam int unsigned EDGE_HOT_COLUMNS = 64;
localparam int unsigned EDGE_FWD_WAIT = 1;

// Mixed traffic takes short drains that start often, so that the reads and writes of the closing
// rank alternate. Read traffic keeps writes away from the closes, so that no drain precharges a
// bank with reads queued.
localparam int unsigned EDGE_MIXED_WRITES = 12;
localparam int unsigned EDGE_MIXED_WQ_HIGH = 8;
localparam int unsigned EDGE_MIXED_WQ_LOW = 2;
localparam int unsigned EDGE_MIXED_WR_AGE = 128;
localparam int unsigned EDGE_MIXED_WR_MAX = 2;
localparam int unsigned EDGE_MIXED_RD_MIN = 2;
localparam int unsigned EDGE_READS_WRITES = 8;
localparam int unsigned EDGE_READS_WQ_HIGH = 24;
localparam int unsigned EDGE_READS_WQ_LOW = 4;
localparam int unsigned EDGE_READS_WR_AGE = 4095;
localparam int unsigned EDGE_READS_WR_MAX = 8;
localparam int unsigned EDGE_READS_RD_MIN = 8;
localparam int unsigned EDGE_WR_MIN = 1;

// Cycles before a due in which the other rank sends no stream and read traffic no write
localparam int unsigned EDGE_QUIET = 150;

// Purpose thresholds
localparam int unsigned EDGE_OPEN_MIN = 16;
localparam int unsigned EDGE_COLUMNS_MIN = 16;

typedef struct {
  bit          tight;
  bit          same_bank;
  int unsigned hits;
  bit          mixed;
} edge_case_t;

typedef struct {
  int unsigned writes;
  int unsigned wq_high;
  int unsigned wq_low;
  int unsigned wr_age;
  int unsigned wr_max;
  int unsigned rd_min;
  int unsigned read_depth;
  int unsigned write_depth;
  int unsigned quiet;
} edge_knobs_t;

// Seeds 1 to 6 are fixed cases and later seeds draw one. The tight sets take tCCD_L and tWTR_L
// down to tCCD_S and tWTR_S, so the rank's own turnarounds come closer to the spacing that t_close
// counts for them. POSTPONE 0 leaves no interval to spare in either mode: the whole rank closes
// from the first owed refresh, which must be paid before the next one falls due.
function automatic edge_case_t edge_case_of(int unsigned run_seed);
  edge_case_t run;
  case (run_seed)
    1: run = '{0, 0, 4, 0};
    2: run = '{0, 1, 4, 1};
    3: run = '{0, 0, 8, 1};
    4: run = '{0, 1, 8, 0};
    5: run = '{1, 0, 6, 0};
    6: run = '{1, 1, 6, 1};
    default: begin
      run.tight = 1'(rand_below(2));
      run.same_bank = 1'(rand_below(2));
      run.hits = 4 + rand_below(5);
      run.mixed = 1'(rand_below(2));
    end
  endcase
  return run;
endfunction

// Traffic settings of the case, each of which a plusarg can override for a probe
function automatic edge_knobs_t edge_knobs_of(edge_case_t run);
  edge_knobs_t knobs;
  knobs.writes = run.mixed ? EDGE_MIXED_WRITES : EDGE_READS_WRITES;
  knobs.wq_high = run.mixed ? EDGE_MIXED_WQ_HIGH : EDGE_READS_WQ_HIGH;
  knobs.wq_low = run.mixed ? EDGE_MIXED_WQ_LOW : EDGE_READS_WQ_LOW;
  knobs.wr_age = run.mixed ? EDGE_MIXED_WR_AGE : EDGE_READS_WR_AGE;
  knobs.wr_max = run.mixed ? EDGE_MIXED_WR_MAX : EDGE_READS_WR_MAX;
  knobs.rd_min = run.mixed ? EDGE_MIXED_RD_MIN : EDGE_READS_RD_MIN;
  knobs.read_depth = 2;
  knobs.write_depth = 1;
  knobs.quiet = EDGE_QUIET;
  void'($value$plusargs("EDGE_WRITES=%d", knobs.writes));
  void'($value$plusargs("EDGE_WQ_HIGH=%d", knobs.wq_high));
  void'($value$plusargs("EDGE_WQ_LOW=%d", knobs.wq_low));
  void'($value$plusargs("EDGE_WR_AGE=%d", knobs.wr_age));
  void'($value$plusargs("EDGE_WR_MAX=%d", knobs.wr_max));
  void'($value$plusargs("EDGE_RD_MIN=%d", knobs.rd_min));
  void'($value$plusargs("EDGE_READ_DEPTH=%d", knobs.read_depth));
  void'($value$plusargs("EDGE_WRITE_DEPTH=%d", knobs.write_depth));
  void'($value$plusargs("EDGE_QUIET=%d", knobs.quiet));
  return knobs;
endfunction

function automatic timing_t edge_timing(edge_case_t run);
  timing_t t = limit_short_timing(0);
  if (run.tight) begin
    t.ccd_l = t.ccd_s;
    t.wtr_l = t.wtr_s;
  end
  t.refi = 16'(limit_least_refi(t, EDGE_POSTPONE, run.hits, run.same_bank));
  return t;
endfunction

function automatic string edge_set_text(timing_t t);
  return $sformatf("tCCD_S %0d, tCCD_L %0d, tWTR_S %0d, tWTR_L %0d, tRTW %0d, tRANK %0d, tRFC %0d, tRFCsb %0d nCK",
                   t.ccd_s, t.ccd_l, t.wtr_s, t.wtr_l, t.rtw, t.rank_turn, t.rfc, t.rfcsb);
endfunction

function automatic string edge_knobs_text(edge_knobs_t knobs, bit mixed);
  return $sformatf("%s traffic: %0d writes on their way, WQ_HIGH %0d, WQ_LOW %0d, WR_AGE_LIMIT %0d, WR_MAX %0d, WR_MIN %0d, RD_MIN %0d, %0d reads and %0d writes a bank, quiet %0d cycles",
                   mixed ? "mixed" : "read", knobs.writes, knobs.wq_high, knobs.wq_low, knobs.wr_age,
                   knobs.wr_max, EDGE_WR_MIN, knobs.rd_min, knobs.read_depth, knobs.write_depth,
                   knobs.quiet);
endfunction

// Owed count of the Refresh rules from the pins. The set is committed inside the second interval,
// which keeps the default tREFI, and every later interval takes the new one. The DRAM model gives
// a commit that lengthens tREFI the new interval from the last tick, so its count runs up to one
// below this one. We take the model's first tick as the first due, and count dues from there.
bit              edge_spec_on = 0;
longint unsigned edge_first_due = 0;
longint unsigned edge_next_due = 0;
int unsigned     edge_due_index = 0;
int unsigned     edge_refi = 0;
longint          edge_spec_base [RANKS];
int unsigned     edge_spec_dues = 0;
int unsigned     edge_spec_refab [RANKS];
int unsigned     edge_spec_refsb [RANKS][BANKS_PER_GROUP];
longint          edge_spec_most [RANKS];
longint unsigned edge_spec_most_cycle [RANKS];
string           edge_spec_over = "";
string           edge_spec_mismatch = "";

function automatic longint unsigned edge_due_cycle(int unsigned index);
  longint unsigned nck = longint'(TIMING_DEFAULT.refi) + longint'(index - 2) * edge_refi;
  return edge_first_due + (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
endfunction

function automatic longint edge_spec_owed(int unsigned rank);
  int unsigned least = edge_spec_refsb[rank][0];
  for (int unsigned s = 1; s < BANKS_PER_GROUP; s++)
    if (edge_spec_refsb[rank][s] < least) least = edge_spec_refsb[rank][s];
  return edge_spec_base[rank] + longint'(edge_spec_dues) - longint'(edge_spec_refab[rank] + least);
endfunction

function automatic void edge_spec_start(int unsigned refi);
  edge_refi = refi;
  edge_due_index = 2;
  edge_next_due = edge_due_cycle(2);
  edge_spec_dues = 0;
  edge_spec_over = "";
  edge_spec_mismatch = "";
  for (int unsigned r = 0; r < RANKS; r++) begin
    edge_spec_base[r] = u_dram.owed_refreshes(r);
    edge_spec_refab[r] = 0;
    edge_spec_most[r] = edge_spec_base[r];
    edge_spec_most_cycle[r] = cycle;
    for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) edge_spec_refsb[r][s] = 0;
  end
  edge_spec_on = 1;
endfunction

// At the falling edge: dues up to this cycle, the bound, the model's count against ours, and
// then the refresh command of this cycle, which counts from the next one
function automatic void edge_spec_sample();
  while (cycle >= edge_next_due) begin
    edge_spec_dues++;
    edge_due_index++;
    edge_next_due = edge_due_cycle(edge_due_index);
  end
  for (int unsigned r = 0; r < RANKS; r++) begin
    longint owed = edge_spec_owed(r);
    longint model_owed = u_dram.owed_refreshes(r);
    if (owed > edge_spec_most[r]) begin
      edge_spec_most[r] = owed;
      edge_spec_most_cycle[r] = cycle;
    end
    if (owed > longint'(EDGE_POSTPONE) + 1 && edge_spec_over == "") begin
      edge_spec_over = $sformatf("rank %0d owes %0d refreshes in cycle %0d, POSTPONE + 1 is %0d", r,
                                 owed, cycle, EDGE_POSTPONE + 1);
      $display("[%0d] refresh_limit_edge: %s", cycle, edge_spec_over);
    end
    if (edge_spec_mismatch == "" &&
        ((edge_refi <= TIMING_DEFAULT.refi) ? model_owed != owed : model_owed > owed))
      edge_spec_mismatch = $sformatf("rank %0d: the DRAM model owes %0d and the bench %0d in cycle %0d", r,
                                     model_owed, owed, cycle);
  end
  if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFAB) edge_spec_refab[phy_cmd0_rank]++;
  if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFSB)
    edge_spec_refsb[phy_cmd0_rank][phy_cmd0_bank[BA_W-1:0]]++;
endfunction

// Bank state and column commands from the pins, and dues and payments of the count above. A
// refresh is due from the cycle in which the count rises and paid in the cycle in which it falls,
// oldest first. At POSTPONE 0 the due blocks ACTs in the whole rank, so the time from due to
// payment is the close of the rank and its refresh.
typedef struct {
  longint unsigned cycle;
  int unsigned     own_columns;
  int unsigned     own_plain;
  int unsigned     other_columns;
  int unsigned     open_banks;
} edge_mark_t;

bit              edge_banks_on = 0;
bit              edge_watch = 0;
int unsigned     edge_hot = 0;
bit              edge_open [RANKS][BANKS_PER_RANK];
longint          edge_owed [RANKS];
edge_mark_t      edge_dues [RANKS][$];
int unsigned     edge_columns [RANKS];
int unsigned     edge_plain [RANKS];
int unsigned     edge_writes [RANKS];
bit              edge_seen [RANKS];
bit              edge_last_write [RANKS];
int unsigned     edge_close_columns [RANKS];
int unsigned     edge_close_writes [RANKS];
int unsigned     edge_turns [RANKS];
int unsigned     edge_payments [RANKS];
int unsigned     edge_most_open [RANKS];
int unsigned     edge_most_columns [RANKS];
longint unsigned edge_longest [RANKS];
edge_mark_t      edge_longest_window [RANKS];

// Hot-rank requests sent and taken per bank, for the feeder
int unsigned     edge_hot_row [BANKS_PER_RANK];
int unsigned     edge_sent_rd [BANKS_PER_RANK];
int unsigned     edge_sent_wr [BANKS_PER_RANK];
int unsigned     edge_done_rd [BANKS_PER_RANK];
int unsigned     edge_done_wr [BANKS_PER_RANK];

function automatic bit edge_closing(int unsigned rank);
  return edge_owed[rank] > 0;
endfunction

// The next due lies within the given number of cycles
function automatic bit edge_due_near(int unsigned cycles);
  return edge_spec_on && edge_next_due > cycle && edge_next_due - cycle <= cycles;
endfunction

function automatic int unsigned edge_open_count(int unsigned rank);
  int unsigned count = 0;
  for (int unsigned b = 0; b < BANKS_PER_RANK; b++) count += edge_open[rank][b];
  return count;
endfunction

function automatic edge_mark_t edge_mark(int unsigned rank);
  edge_mark_t mark;
  mark.cycle = cycle;
  mark.own_columns = edge_columns[rank];
  mark.own_plain = edge_plain[rank];
  mark.other_columns = edge_columns[RANKS-1-rank];
  mark.open_banks = edge_open_count(rank);
  return mark;
endfunction

// The window of a payment: its length and the commands in it, and the banks open at its due
function automatic void edge_paid(int unsigned rank);
  edge_mark_t due = edge_dues[rank].pop_front();
  edge_mark_t window;
  window.cycle = cycle - due.cycle;
  window.own_columns = edge_columns[rank] - due.own_columns;
  window.own_plain = edge_plain[rank] - due.own_plain;
  window.other_columns = edge_columns[RANKS-1-rank] - due.other_columns;
  window.open_banks = due.open_banks;
  edge_payments[rank]++;
  if (window.own_columns > edge_most_columns[rank]) edge_most_columns[rank] = window.own_columns;
  if (window.cycle > edge_longest[rank]) begin
    edge_longest[rank] = window.cycle;
    edge_longest_window[rank] = window;
  end
endfunction

function automatic void edge_row(cmd_e command, int unsigned rank, int unsigned bank);
  if (command == CMD_ACT) edge_open[rank][bank] = 1;
  if (command == CMD_PRE) edge_open[rank][bank] = 0;
endfunction

function automatic void edge_column(cmd_e command, int unsigned rank, int unsigned bank,
                                    int unsigned col, bit ap);
  bit write = (command == CMD_WR);
  if (ap) edge_open[rank][bank] = 0;
  if (!edge_watch) return;
  edge_columns[rank]++;
  if (!ap) edge_plain[rank]++;
  if (write) edge_writes[rank]++;
  if (edge_closing(rank)) begin
    edge_close_columns[rank]++;
    if (write) edge_close_writes[rank]++;
    if (edge_seen[rank] && write != edge_last_write[rank]) edge_turns[rank]++;
  end
  edge_seen[rank] = 1;
  edge_last_write[rank] = write;
  if (rank == edge_hot && col < EDGE_HOT_COLUMNS && !write) edge_done_rd[bank]++;
  if (rank == edge_hot && col >= EDGE_HOT_COLUMNS && write) edge_done_wr[bank]++;
endfunction

function automatic void edge_dues_sample();
  for (int unsigned r = 0; r < RANKS; r++) begin
    longint owed = edge_spec_owed(r);
    while (owed > edge_owed[r]) begin
      edge_mark_t mark = edge_mark(r);
      if (mark.open_banks > edge_most_open[r]) edge_most_open[r] = mark.open_banks;
      edge_dues[r].push_back(mark);
      edge_owed[r]++;
    end
    while (owed < edge_owed[r]) begin
      if (edge_dues[r].size() != 0) edge_paid(r);
      edge_owed[r]--;
    end
  end
endfunction

always @(negedge clk) begin : edge_monitor
  if (edge_banks_on && rst_n === 1'b1) begin
    if (edge_first_due == 0 && u_dram.owed_refreshes(0) > 0) edge_first_due = cycle;
    if (edge_spec_on) edge_spec_sample();
    if (edge_watch) edge_dues_sample();
    if (phy_cmd0_valid === 1'b1) edge_row(cmd_e'(phy_cmd0_cmd), phy_cmd0_rank, phy_cmd0_bank);
    if (phy_cmd1_valid === 1'b1 && cmd_e'(phy_cmd1_cmd) inside {CMD_RD, CMD_WR})
      edge_column(cmd_e'(phy_cmd1_cmd), phy_cmd1_rank, phy_cmd1_bank, phy_cmd1_col, phy_cmd1_ap);
  end
end

function automatic void edge_watch_start();
  for (int unsigned r = 0; r < RANKS; r++) begin
    edge_owed[r] = edge_spec_owed(r);
    edge_dues[r].delete();
    edge_columns[r] = 0;
    edge_plain[r] = 0;
    edge_writes[r] = 0;
    edge_seen[r] = 0;
    edge_last_write[r] = 0;
    edge_close_columns[r] = 0;
    edge_close_writes[r] = 0;
    edge_turns[r] = 0;
    edge_payments[r] = 0;
    edge_most_open[r] = 0;
    edge_most_columns[r] = 0;
    edge_longest[r] = 0;
    edge_longest_window[r] = '{default: 0};
    for (longint i = 0; i < edge_owed[r]; i++) edge_dues[r].push_back(edge_mark(r));
  end
  for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
    edge_sent_rd[b] = 0;
    edge_sent_wr[b] = 0;
    edge_done_rd[b] = 0;
    edge_done_wr[b] = 0;
  end
  edge_watch = 1;
endfunction

// Traffic. Each bank of the hot rank has one row, with reads to its first 64 lines and writes
// to the others, so that no read of the feeder forwards. The feeder keeps read_depth reads and
// write_depth writes of every bank on their way, and while the rank closes only those of its open
// banks, so each open bank keeps a hit queued for as long as the closing hits last. Read traffic
// sends no write from quiet cycles before a due to the payment.
task automatic edge_feed(int unsigned rank, edge_knobs_t knobs, bit mixed);
  int unsigned next_rd = 0;
  int unsigned next_wr = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;
  while (!bound_stop) begin
    bit          closing = edge_closing(rank);
    bit          write_stop = !mixed && (closing || edge_due_near(knobs.quiet));
    int unsigned writes_on_way = 0;
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) writes_on_way += edge_sent_wr[b] - edge_done_wr[b];

    if (u_axi.ar_backlog() < 2)
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
        int unsigned bank = (next_rd + k) % BANKS_PER_RANK;
        if ((closing && !edge_open[rank][bank]) || edge_sent_rd[bank] - edge_done_rd[bank] >= knobs.read_depth)
          continue;
        u_axi.read(req_id(reads % EDGE_READERS, reads / EDGE_READERS),
                   line_addr(make_line(rank, bank, edge_hot_row[bank], rand_below(EDGE_HOT_COLUMNS))));
        edge_sent_rd[bank]++;
        reads++;
        next_rd = (bank + 1) % BANKS_PER_RANK;
        break;
      end

    // Each write of a bank takes the next line of its write half, so no two coalesce
    if (!write_stop && u_axi.aw_backlog() < 2 && writes_on_way < knobs.writes)
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
        int unsigned bank = (next_wr + k) % BANKS_PER_RANK;
        line_t       line;
        if ((closing && !edge_open[rank][bank]) || edge_sent_wr[bank] - edge_done_wr[bank] >= knobs.write_depth)
          continue;
        line = make_line(rank, bank, edge_hot_row[bank],
                         EDGE_HOT_COLUMNS + edge_sent_wr[bank] % (128 - EDGE_HOT_COLUMNS));
        write_line(req_id(EDGE_WRITER, writes), line, random_data(),
                   rand_pct(10) ? random_strb() : STRB_FULL);
        edge_sent_wr[bank]++;
        writes++;
        next_wr = (bank + 1) % BANKS_PER_RANK;
        break;
      end
    @(posedge clk);
  end
endtask

// Row-hit bursts to the other rank, so that its column stream stays dense. The stream pauses
// shortly before each due, so that the hot rank holds most of the reorder buffer when the due
// blocks its ACTs, and it resumes with the due, ready for the other rank's ACTs after its refresh.
task automatic edge_stream(int unsigned rank, int unsigned quiet);
  int unsigned n = 0;
  while (!bound_stop) begin
    if (!edge_due_near(quiet) && model.outstanding_reads_of(EDGE_STREAMER) < 2 &&
        u_axi.ar_backlog() < 2) begin
      line_t line = make_line(rank, rand_below(BANKS_PER_RANK), rand_below(1 << ROW_W),
                              EDGE_STREAM_LINES * rand_below(128 / EDGE_STREAM_LINES));
      u_axi.read(req_id(EDGE_STREAMER, n), line_addr(line), 8'(EDGE_STREAM_LINES - 1));
      n++;
    end
    @(posedge clk);
  end
endtask

// A write of a line of the other rank and at once a read of it, which forwards from the write's
// slot. At FWD_WAIT 1 a copy that waits a cycle asks for a column bubble.
task automatic edge_forwards(int unsigned rank, output int unsigned pairs);
  pairs = 0;
  while (!bound_stop) begin
    line_t line = make_line(rank, rand_below(BANKS_PER_RANK), rand_below(1 << ROW_W),
                            rand_below(128));
    throttle(2);
    if (bound_stop) break;
    write_line(req_id(EDGE_FORWARDER, pairs), line, random_data());
    read_line(req_id(EDGE_FORWARDER, pairs), line);
    pairs++;
    wait_cycles(8 + rand_below(16));
  end
endtask

// Scheduler and host settings of the traffic
task automatic edge_program_traffic(edge_knobs_t knobs, string name);
  logic [31:0] word;
  reg_read(REG_HOST_CFG, word);
  word[31:24] = 8'(EDGE_FWD_WAIT);
  reg_write_taken(REG_HOST_CFG, word, {name, ": HOST_CFG.FWD_WAIT"});
  reg_read(REG_SCHED_WM, word);
  word[5:0] = 6'(knobs.wq_high);
  word[13:8] = 6'(knobs.wq_low);
  word[27:16] = 12'(knobs.wr_age);
  reg_write_taken(REG_SCHED_WM, word, {name, ": SCHED_WM"});
  reg_write_taken(REG_DRAIN_CFG, (knobs.rd_min << DRAIN_CFG_RD_MIN) | (EDGE_WR_MIN << DRAIN_CFG_WR_MIN) |
                  (knobs.wr_max << DRAIN_CFG_WR_MAX), {name, ": DRAIN_CFG"});

  // The streamer must not be demoted, so that its commands compete with the closing ones
  reg_read(REG_CTRL, word);
  word[CTRL_BL_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, word, {name, ": CTRL.BL_ENABLE 0"});
  reg_write(REG_CNT_CLEAR, 32'h0);
endtask

// The set takes the least tREFI that the limits accept for POSTPONE 0 and its MAINT_HIT and mode.
// One rank is hot: the feeder keeps every one of its banks open with hits queued, and the other
// rank streams row hits and forwards reads. Both ranks fall due in the same cycles, and the
// other rank's stream resumes after its own refresh while the hot rank still closes. The
// refusals come last, so a register block that takes them still runs the traffic.
task automatic test_refresh_limit_edge();
  string           name = "refresh_limit_edge";
  edge_case_t      run = edge_case_of(seed);
  edge_knobs_t     knobs = edge_knobs_of(run);
  timing_t         timing = edge_timing(run);
  timing_t         step = timing;
  int unsigned     need = limit_t_close(timing, run.hits) + limit_t_ref(timing, run.same_bank);
  int unsigned     budget = 32 * (run.hits + 1);
  int unsigned     other;
  int unsigned     pairs;
  int unsigned     bubbles;
  int unsigned     drains;
  longint unsigned longest_nck = 0;
  longint unsigned begin_cycle;
  logic [31:0]     word;

  step.refi = timing.refi - 16'd1;
  edge_hot = rand_below(RANKS);
  other = RANKS - 1 - edge_hot;
  $display("%s: %s; %s; %s", name, limit_text(timing, EDGE_POSTPONE, run.hits, run.same_bank),
           edge_set_text(timing), edge_knobs_text(knobs, run.mixed));
  if (timing.refi <= 4 * commit_limit_of(timing) + 1 ||
      !limits_ok(timing, EDGE_POSTPONE, run.hits, run.same_bank) ||
      limits_ok(step, EDGE_POSTPONE, run.hits, run.same_bank)) begin
    fail($sformatf("%s: bench fault, the set is not the least tREFI of the postponement limit", name));
    return;
  end
  watchdog_limit = (EDGE_TICKS + 8) * cycles_of(timing.refi) + 4 * cycles_of(TIMING_DEFAULT.refi) +
                   150_000;

  // Power-up, then the set at the edge inside the second interval, so that the dues of the new
  // tREFI follow the rules exactly. The first refresh is paid before the count starts.
  start();
  edge_banks_on = 1;
  while (edge_first_due == 0) @(posedge clk);
  while (u_dram.owed_refreshes(0) != 0 || u_dram.owed_refreshes(1) != 0) @(posedge clk);
  closing_program(timing, EDGE_POSTPONE, run.hits, run.same_bank, name);
  edge_program_traffic(knobs, name);
  if (cycle + 16 >= edge_first_due + cycles_of(TIMING_DEFAULT.refi)) begin
    fail($sformatf("%s: bench fault, the set was in force only in cycle %0d, after the second due", name,
                   cycle));
    return;
  end
  edge_spec_start(timing.refi);
  for (int unsigned b = 0; b < BANKS_PER_RANK; b++) edge_hot_row[b] = 64 + rand_below(60_000);

  closing_bound_start();
  edge_watch_start();
  bound_stop = 0;
  begin_cycle = cycle;
  fork
    edge_feed(edge_hot, knobs, run.mixed);
    edge_stream(other, knobs.quiet);
    edge_forwards(other, pairs);
    bound_poll_status();
    begin
      closing_wait_ticks(EDGE_TICKS);
      bound_stop = 1;
    end
  join
  wait_quiet(100_000);
  bound_monitor = 0;
  edge_watch = 0;
  edge_spec_on = 0;
  edge_banks_on = 0;
  reg_field(REG_CNT_BUBBLE, 0, 16, bubbles);
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  for (int unsigned r = 0; r < RANKS; r++)
    if (edge_longest[r] * NCK_PER_CYCLE > longest_nck) longest_nck = edge_longest[r] * NCK_PER_CYCLE;

  $display(
      "RESULT %s: %s; %s; %s; hot rank %0d; most owed %0d and %0d (bench count), %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads; longest due to payment %0d and %0d nCK in %0d and %0d payments, against t_close + t_ref %0d nCK (margin %0d nCK) and tREFI %0d nCK; longest close of rank %0d: %0d column commands of its own (%0d without auto-precharge) against 32 x (MAINT_HIT + 1) = %0d, %0d of rank %0d, %0d banks open at its due; most banks of rank %0d open at a due %0d, most own column commands in one close %0d; while closing %0d and %0d column commands, %0d and %0d WR, %0d and %0d turns between RD and WR; %0d drains, %0d column bubbles, %0d forward pairs; %0d dues in %0d cycles; %0d and %0d column commands, %0d and %0d WR",
      name, limit_text(timing, EDGE_POSTPONE, run.hits, run.same_bank), edge_set_text(timing),
      edge_knobs_text(knobs, run.mixed), edge_hot, edge_spec_most[0], edge_spec_most[1],
      bound_most[0], bound_most[1], bound_status_most[0], bound_status_most[1], bound_status_reads,
      edge_longest[0] * NCK_PER_CYCLE, edge_longest[1] * NCK_PER_CYCLE, edge_payments[0],
      edge_payments[1], need, longint'(need) - longint'(longest_nck), timing.refi, edge_hot,
      edge_longest_window[edge_hot].own_columns, edge_longest_window[edge_hot].own_plain, budget,
      edge_longest_window[edge_hot].other_columns, other, edge_longest_window[edge_hot].open_banks,
      edge_hot, edge_most_open[edge_hot], edge_most_columns[edge_hot], edge_close_columns[0],
      edge_close_columns[1], edge_close_writes[0], edge_close_writes[1], edge_turns[0], edge_turns[1],
      drains, bubbles, pairs, edge_spec_dues, cycle - begin_cycle, edge_columns[0], edge_columns[1],
      edge_writes[0], edge_writes[1]);

  // The bound on both counts, and the close against the time that the limit allows for it
  if (edge_spec_mismatch != "") fail($sformatf("%s: bench fault, %s", name, edge_spec_mismatch));
  if (edge_spec_over != "") fail($sformatf("%s: %s", name, edge_spec_over));
  bound_check_most(name);
  for (int unsigned r = 0; r < RANKS; r++)
    if (edge_longest[r] * NCK_PER_CYCLE > need)
      fail($sformatf("%s: rank %0d took %0d nCK from a refresh due to its payment, above t_close + t_ref = %0d nCK",
                     name, r, edge_longest[r] * NCK_PER_CYCLE, need));

  // Purpose
  if (edge_payments[edge_hot] < EDGE_TICKS / 2)
    fail($sformatf("%s: only %0d payments of the hot rank timed, so the stimulus missed its purpose", name,
                   edge_payments[edge_hot]));
  if (edge_most_open[edge_hot] < EDGE_OPEN_MIN || edge_most_columns[edge_hot] < EDGE_COLUMNS_MIN)
    fail($sformatf("%s: at most %0d banks of the hot rank open at a due and %0d column commands in a close, so the stimulus missed its purpose",
                   name, edge_most_open[edge_hot], edge_most_columns[edge_hot]));
  if (run.mixed && (edge_turns[edge_hot] == 0 || edge_close_writes[edge_hot] == 0))
    fail($sformatf("%s: no turn between RD and WR while the hot rank closed, so the stimulus missed its purpose",
                   name));
  if (edge_longest_window[edge_hot].other_columns == 0)
    fail($sformatf("%s: no column command of the other rank in the longest close, so the stimulus missed its purpose",
                   name));
  if (bubbles == 0 || drains == 0)
    fail($sformatf("%s: %0d bubbles and %0d drains, so the stimulus missed its purpose", name, bubbles,
                   drains));
  wait_host_idle();
  check_backdoor();

  // One step past the limit from the set in force
  limit_commit_refused(step, $sformatf("%s: COMMIT at tREFI %0d nCK", name, step.refi));
  reg_read(REG_HIT_LIMIT, word);
  word[HIT_LIMIT_MAINT_HIT+:8] = 8'(run.hits + 1);
  limit_expect_refused(REG_HIT_LIMIT, word, 4'hF, $sformatf("%s: MAINT_HIT %0d", name, run.hits + 1));
  if (!run.same_bank && !limit_postpone_ok(timing, EDGE_POSTPONE, run.hits, 1)) begin
    reg_read(REG_CTRL, word);
    word[CTRL_REF_SAME_BANK] = 1'b1;
    limit_expect_refused(REG_CTRL, word, 4'hF, $sformatf("%s: CTRL.REF_SAME_BANK 1", name));
  end
endtask
