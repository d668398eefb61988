// W beats held on forward copies while read returns and WR fetches take every port cycle

localparam int unsigned DENSE_WINDOW = 20_000;
localparam int unsigned DENSE_TARGET_GAP = 40;
localparam int unsigned DENSE_MAX_READERS = 7;
localparam int unsigned DENSE_BUS_GOAL_PCT = 90;
localparam int unsigned DENSE_ROB_LINES = 64;
localparam int unsigned DENSE_FWD_WAIT = 1;

// Stimulus knobs, with plusargs of the same names for exploring denser mixes
int unsigned dense_readers = 7;
int unsigned dense_depth = 8;
int unsigned dense_len = 8;
int unsigned dense_rob_cap = 9;
int unsigned dense_wr_max = 255;
int unsigned dense_rd_min = 255;
int unsigned dense_rd_age = 1024;
int unsigned dense_writers = 0;
int unsigned dense_write_gap = 0;
int unsigned dense_target_gap = DENSE_TARGET_GAP;
int unsigned dense_second_delay = 2;
int unsigned dense_fwd_wait = DENSE_FWD_WAIT;
bit          dense_busy[longint unsigned];

int unsigned dense_run;
int unsigned dense_run_max;
int unsigned dense_runs_past_wait;
int unsigned dense_wait_bound;
longint unsigned dense_wait_max;

// Busy runs of the data bus, and every beat's WREADY wait against the bound at the most
// forwarding reads the reorder buffer can hold
always @(posedge clk) begin
  if (hold_measure) begin
    dense_busy[cycle] = phy_rd_valid || phy_wr_valid;
    if (phy_rd_valid || phy_wr_valid) begin
      dense_run++;
      if (dense_run > dense_run_max) dense_run_max = dense_run;
      if (dense_run == hold_fwd_wait + 1) dense_runs_past_wait++;
    end else begin
      dense_run = 0;
    end
  end
  if (dense_wait_bound != 0 && u_sb.w_presented) begin
    if (u_sb.w_hold_now() > dense_wait_max) dense_wait_max = u_sb.w_hold_now();
    if (u_sb.w_hold_now() > dense_wait_bound)
      fail($sformatf("WREADY low for %0d cycles under a presented W beat to line 0x%07h, bound %0d",
                     u_sb.w_hold_now(), model.next_w_line(), dense_wait_bound));
  end
end

// Short row-hit read bursts from up to seven requesters (every one but the target requester),
// each keeping dense_depth bursts outstanding. Reader i takes bank 0 or 3 of every bank group
// of both ranks in its own order, so that consecutive bursts change rank and bank group, and
// each bank is read along one row at a time.
task automatic dense_read_streams();
  int unsigned column[RANKS][BANKS_PER_RANK];
  int unsigned row[RANKS][BANKS_PER_RANK];
  int unsigned turn[DENSE_MAX_READERS];
  for (int unsigned r = 0; r < RANKS; r++)
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
      column[r][b] = 0;
      row[r][b] = 24000 + 64 * (r * BANKS_PER_RANK + b);
    end
  foreach (turn[i]) turn[i] = 5 * i;
  while (!hold_stop) begin
    for (int unsigned i = 0; i < dense_readers; i++) begin
      int unsigned requester = (i < HOLD_TARGET_REQ) ? i : i + 1;
      if (model.outstanding_reads_of(requester) < dense_depth && u_axi.ar_backlog() < 2) begin
        int unsigned step = turn[i] % (2 * GROUPS_PER_RANK * 2);
        int unsigned rank = step % 2;
        int unsigned group = (step / 2) % GROUPS_PER_RANK;
        int unsigned bank = BANKS_PER_GROUP * group + ((step / (2 * GROUPS_PER_RANK)) % 2) * 3;
        u_axi.read(8'(requester) | 8'(rand_below(4) << 3),
                   line_addr(make_line(rank, bank, row[rank][bank], column[rank][bank])),
                   8'(dense_len - 1));
        column[rank][bank] += dense_len;
        if (column[rank][bank] + dense_len > 128) begin
          column[rank][bank] = 0;
          row[rank][bank]++;
        end
        turn[i] += 3;
      end
    end
    @(posedge clk);
  end
endtask

// Row-hit write bursts of 8 full lines on both ranks, bank 1 of groups 4 to 7, with at most
// eleven W beats queued ahead of a target's beat
task automatic dense_write_stream();
  int unsigned n = 0;
  while (!hold_stop) begin
    if (dense_writers != 0 && u_axi.aw_backlog() < 2 && u_axi.w_queue.size() < 4) begin
      data_t data_list[$];
      strb_t strb_list[$];
      int unsigned stream = n % dense_writers;
      int unsigned base = (n / 8) * 8;
      for (int unsigned k = 0; k < 8; k++) begin
        data_list.push_back(random_data());
        strb_list.push_back(STRB_FULL);
      end
      u_axi.write(8'h07, line_addr(make_line(stream % 2, 17 + 4 * (stream / 2),
                                             32000 + base / 128, base % 128)),
                  8'd7, BURST_INCR, data_list, strb_list);
      n++;
      if (dense_write_gap != 0) wait_cycles(dense_write_gap);
    end
    @(posedge clk);
  end
endtask

// A write, a read that forwards from its slot, and a second write to the line
task automatic dense_targets();
  int unsigned k = 0;
  while (!hold_stop) begin
    line_t line = make_line(k % 2, 2 + 4 * (k % 8), 41000 + k, (5 * k) % 128);
    int unsigned from = u_sb.w_holds.size();
    longint unsigned begin_cycle = cycle;
    bit accepted = 0;
    hold_target_lines.push_back(line);
    write_line(8'h0F, line, random_data());
    while (!accepted && !hold_stop && cycle - begin_cycle < 4000) begin
      @(posedge clk);
      for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
        if (u_sb.w_holds[i].line == line) accepted = 1;
    end
    read_line(8'(HOLD_TARGET_REQ) | 8'((k % 32) << 3), line);
    wait_cycles(dense_second_delay + k % 4);
    hold_second_beat[line] = 1;
    write_line(8'h0F, line, random_data(), (k % 2 == 0) ? STRB_FULL : random_strb());
    k++;
    wait_cycles(dense_target_gap);
  end
endtask

// The densest traffic we can make: the smallest rank turnaround, no refresh, long read and
// write phases, and read bursts over both ranks. Refresh is off because a REFab takes one rank
// out for 177 cycles, and one rank alone fills only every second burst slot. The write streams
// are off by default, because with them the reads lose more bus cycles than the writes fill
// (in one run a single write stream took bus use from 88% to 43%), so the only writes are
// those of the targets.
task automatic test_forward_hold_dense(bit marked);
  timing_t         dense = TIMING_DEFAULT;
  line_t           targets[$];
  logic     [31:0] host_cfg;
  logic     [31:0] drain_cfg;
  logic     [31:0] bubbles;
  logic     [31:0] mark;
  logic     [31:0] ctrl_dense;
  bit              bubble_error;
  int unsigned     forwarded = 0;
  int unsigned     second_beats = 0;
  int unsigned     held_beats = 0;
  int unsigned     starved = 0;
  int unsigned     long_holds = 0;
  int unsigned     least_idle = DENSE_WINDOW;
  longint unsigned starved_max = 0;
  int unsigned     worst_bound;
  real             bus_pct;
  longint unsigned target_max = 0;
  longint unsigned other_max = 0;
  string           name = marked ? "forward_hold_dense_marked" : "forward_hold_dense";

  void'($value$plusargs("DENSE_READERS=%d", dense_readers));
  void'($value$plusargs("DENSE_DEPTH=%d", dense_depth));
  void'($value$plusargs("DENSE_LEN=%d", dense_len));
  if (dense_len == 0 || dense_len > 16) dense_len = 4;
  void'($value$plusargs("DENSE_ROB_CAP=%d", dense_rob_cap));
  void'($value$plusargs("DENSE_WR_MAX=%d", dense_wr_max));
  void'($value$plusargs("DENSE_RD_MIN=%d", dense_rd_min));
  void'($value$plusargs("DENSE_RD_AGE=%d", dense_rd_age));
  void'($value$plusargs("DENSE_WRITERS=%d", dense_writers));
  void'($value$plusargs("DENSE_WRITE_GAP=%d", dense_write_gap));
  void'($value$plusargs("DENSE_TARGET_GAP=%d", dense_target_gap));
  void'($value$plusargs("DENSE_SECOND_DELAY=%d", dense_second_delay));
  void'($value$plusargs("DENSE_FWD_WAIT=%d", dense_fwd_wait));
  if (dense_fwd_wait == 0 || dense_fwd_wait > 255) dense_fwd_wait = DENSE_FWD_WAIT;
  if (dense_readers > DENSE_MAX_READERS) dense_readers = DENSE_MAX_READERS;
  if (dense_writers > 8) dense_writers = 8;

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);
  dense.rank_turn = 8'd0;
  commit_timing(dense);

  // RFM and the sampler go off too. Each RFM or DRFM makes its banks' hits
  // closing commands, which the other rank then alternates with, and at a
  // rank turnaround of 0 that alone costs about a point of bus use.
  reg_read(REG_CTRL, ctrl_dense);
  ctrl_dense[CTRL_RFM_ENABLE] = 1'b0;
  ctrl_dense[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl_dense, "CTRL without RFM and sampler");

  // The shortest FWD_WAIT, so that a copy kept off the ports for one cycle asks for its
  // bubble, a reorder-buffer cap that leaves the target requester its slots, and long read
  // phases and drains, which a read age limit above the drain length lets run
  reg_read(REG_HOST_CFG, host_cfg);
  host_cfg[HOST_CFG_ROB_CAP+:7] = 7'(dense_rob_cap);
  host_cfg[HOST_CFG_FWD_WAIT+:8] = 8'(dense_fwd_wait);
  reg_write(REG_HOST_CFG, host_cfg);
  reg_expect(REG_HOST_CFG, host_cfg, 32'hFF00_0000, "HOST_CFG.FWD_WAIT");
  hold_fwd_wait = dense_fwd_wait;
  drain_cfg = DRAIN_CFG_RESET;
  drain_cfg[DRAIN_CFG_WR_MAX+:8] = 8'(dense_wr_max);
  drain_cfg[DRAIN_CFG_RD_MIN+:8] = 8'(dense_rd_min);
  reg_write(REG_DRAIN_CFG, drain_cfg);
  reg_write(REG_READ_AGE, dense_rd_age);

  if (marked) begin
    reg_write(REG_BUCKET_CFG, 32'h0);
    reg_write(REG_MARK, (32'h1 << MARK_SET) | (32'h0 << MARK_RANK) | (32'h3 << MARK_DEVICE));
    u_dram.set_dead_device(0, 3, 1);
    reg_read(REG_MARK, mark);
    if (!mark[0] || mark[7:4] != 4'd3) fail($sformatf("MARK reads 0x%04h after marking", mark));
  end

  hold_worst_forwards = 0;
  hold_bound = forward_hold_bound(hold_fwd_wait, rd_latency, 1);
  hold_stop = 0;
  hold_second_beat.delete();
  hold_target_lines.delete();
  hold_bus_cycles = 0;
  hold_rd_valids = 0;
  hold_wr_valids = 0;
  dense_run = 0;
  dense_run_max = 0;
  dense_runs_past_wait = 0;
  dense_wait_max = 0;
  dense_busy.delete();
  dense_wait_bound = forward_hold_bound(hold_fwd_wait, rd_latency, DENSE_ROB_LINES);
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;
  reg_write(REG_CNT_CLEAR, 32'h0);
  hold_measure = 1;
  fork
    dense_read_streams();
    dense_write_stream();
    dense_targets();
    begin
      wait_cycles(DENSE_WINDOW);
      hold_stop = 1;
    end
  join
  hold_measure = 0;
  targets = hold_target_lines;
  wait_quiet(100_000);
  wait_host_idle();
  u_sb.w_hold_log = 0;
  dense_wait_bound = 0;

  foreach (targets[i]) if (u_mon.reads_of(targets[i]) == 0) forwarded++;
  begin
    int unsigned seen[line_t];
    foreach (u_sb.w_holds[i]) begin
      longint unsigned hold = u_sb.w_holds[i].accept - u_sb.w_holds[i].present;
      line_t line = u_sb.w_holds[i].line;
      if (hold_second_beat.exists(line)) begin
        longint unsigned wr = u_mon.first_wr_after(line, 0);
        seen[line] = seen.exists(line) ? seen[line] + 1 : 1;
        if (seen[line] >= 2 && (wr == 0 || wr >= u_sb.w_holds[i].accept)) begin
          second_beats++;
          if (hold != 0) held_beats++;
          if (hold > target_max) target_max = hold;

          // A hold of FWD_WAIT or more with the data bus busy in each of its cycles is the
          // case the column bubble exists for
          if (hold >= hold_fwd_wait) begin
            bit all_busy = 1;
            int unsigned idle = 0;
            for (longint unsigned c = u_sb.w_holds[i].present; c < u_sb.w_holds[i].accept; c++)
              if (!dense_busy.exists(c) || !dense_busy[c]) begin
                all_busy = 0;
                idle++;
              end
            long_holds++;
            if (idle < least_idle) least_idle = idle;
            if (all_busy) begin
              starved++;
              if (hold > starved_max) starved_max = hold;
            end
          end
          continue;
        end
      end
      if (hold > other_max) other_max = hold;
    end
  end
  u_apb.read_err(REG_CNT_BUBBLE, bubbles, bubble_error);
  worst_bound = forward_hold_bound(hold_fwd_wait, rd_latency, hold_worst_forwards);
  bus_pct = 100.0 * real'(hold_bus_cycles) / real'(DENSE_WINDOW);

  $display(
      "RESULT %s: longest hold %0d cycles on a beat with a forward copy waiting (bound %0d at N = %0d, the most reads forwarding during a hold), %0d of %0d such beats held, %0d of %0d target reads forwarded, longest hold of other beats %0d cycles, longest WREADY wait %0d against %0d at N = %0d",
      name, target_max, worst_bound, hold_worst_forwards, held_beats, second_beats, forwarded,
      targets.size(), other_max, dense_wait_max,
      forward_hold_bound(hold_fwd_wait, rd_latency, DENSE_ROB_LINES), DENSE_ROB_LINES);
  $display("RESULT %s: %0d held beats waited FWD_WAIT or longer with the data bus busy in every cycle of the hold, the longest %0d cycles; %0d beats waited FWD_WAIT or longer, with at least %0d idle bus cycles in each hold",
           name, starved, starved_max, long_holds, (long_holds != 0) ? least_idle : 0);
  $display(
      "RESULT %s: data bus in use in %0.1f%% of %0d cycles (%0d read returns, %0d write beats), longest busy run %0d cycles, %0d runs longer than FWD_WAIT %0d, tRANK 0, refresh off, %0d read requesters with %0d bursts of %0d lines each, %0d write streams with %0d cycles between bursts, a target every %0d cycles with its second write %0d cycles after the read, ROB_CAP %0d, WR_MAX %0d, RD_MIN %0d, RD_AGE_LIMIT %0d, CNT_BUBBLE %0d%s",
      name, bus_pct, DENSE_WINDOW, hold_rd_valids, hold_wr_valids, dense_run_max,
      dense_runs_past_wait, hold_fwd_wait, dense_readers, dense_depth, dense_len, dense_writers,
      dense_write_gap, dense_target_gap, dense_second_delay, dense_rob_cap,
      dense_wr_max, dense_rd_min, dense_rd_age, bubbles[15:0], bubble_error ? " (PSLVERR)" : "");

  if (target_max > worst_bound)
    fail($sformatf("a W beat with a forward copy waiting was held %0d cycles, bound %0d",
                   target_max, worst_bound));
  if (forwarded < targets.size() / 2)
    fail($sformatf("only %0d of %0d target reads forwarded, so the stimulus missed", forwarded,
                   targets.size()));
  if (bus_pct < real'(DENSE_BUS_GOAL_PCT))
    fail($sformatf("the data bus was in use in only %0.1f%% of cycles, below the %0d%% this test needs to starve forward copies",
                   bus_pct, DENSE_BUS_GOAL_PCT));
  if (starved == 0)
    fail("no W beat was held FWD_WAIT cycles or longer with the data bus busy throughout, so the stimulus missed the starvation case");
  if (bubble_error) fail("CNT_BUBBLE answers PSLVERR");
  else if (bubbles[15:0] == 0) fail("CNT_BUBBLE reads 0, so no forward copy took a column bubble");
  hold_bound = 0;
  if (marked) u_dram.set_dead_device(0, 3, 0);
  check_backdoor();
endtask
