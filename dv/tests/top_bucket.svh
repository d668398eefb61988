// Reads of many banks in the top age bucket at once, watched reads in the highest-numbered banks

localparam int unsigned TOP_LISTED = 7;
localparam int unsigned TOP_WATCH_FIRST = 28;
localparam int unsigned TOP_LISTED_DEPTH = 4;
localparam int unsigned TOP_PROBES = 6;
localparam int unsigned TOP_PROBE_DEPTH = 16;
localparam int unsigned TOP_HOLD = 200;
localparam int unsigned TOP_PERIOD = 2000;
localparam int unsigned TOP_RUN = 20_000;
localparam int unsigned TOP_BUCKET_AGE = 120;

typedef struct {
  longint unsigned arrival;
  int unsigned     ahead;
  bit              listed;
  longint unsigned counted;
  longint unsigned slot_lost;
  longint unsigned timing_wait;
  longint unsigned disabled;
  longint unsigned maint;
  longint unsigned uncounted;
  int unsigned     maint_commands;
  bit              maint_at_arrival;
} top_read_t;

typedef struct {
  longint unsigned counted;
  longint unsigned slot_lost;
  longint unsigned timing_wait;
  longint unsigned disabled;
  longint unsigned maint;
  longint unsigned uncounted;
} bank_cycles_t;

int unsigned  top_maint_commands [RANKS][BANKS_PER_RANK];
logic [2:0]   top_ready_history [RANKS][BANKS_PER_RANK];
bit           top_listed_lines [loc_key_t];
top_read_t    top_reads [loc_key_t];
bank_cycles_t top_banks [RANKS][BANKS_PER_RANK];

// Results per run
int unsigned     top_checked [2];
int unsigned     top_skipped [2];
int unsigned     top_over [2];
int unsigned     top_lost_over [2];
longint unsigned top_worst_wait [2];
longint unsigned top_worst_lost [2];
longint unsigned top_worst_counted [2];
longint signed   top_worst_margin [2];
int unsigned     top_most_ahead;
int unsigned     top_busy_banks_max [RANKS];
longint unsigned top_busy_banks_sum [RANKS];
longint unsigned top_samples;
string           top_first_over [2];

// The specification's blacklist bound B for a read with Q reads ahead of it, with a blacklist age
// limit of 0 for a read that is never demoted. N is the number of banks of a rank.
function automatic longint unsigned top_bound(int unsigned ahead, int unsigned age_limit);
  int unsigned rd_age = READ_AGE_RESET & 12'hFFF;
  int unsigned top_age = (rd_age > TOP_BUCKET_AGE) ? rd_age : TOP_BUCKET_AGE;
  longint unsigned overdue = (top_age + 2 > age_limit) ? top_age + 2 - age_limit : 0;
  return age_limit + overdue + (5 + BANKS_PER_RANK - 1) * (6 * ahead + 7);
endfunction

function automatic longint unsigned top_lost_bound(int unsigned ahead);
  return (BANKS_PER_RANK - 1) * (6 * ahead + 7);
endfunction

// Maintenance of a bank: a refresh, RFM or DRFM that covers it now, or its busy time after one
function automatic bit top_maint_now(int unsigned rank, int unsigned bank);
  if (phy_cmd0_valid && phy_cmd0_rank == rank)
    case (phy_cmd0_cmd)
      CMD_REFAB: return 1;
      CMD_REFSB, CMD_RFM: return phy_cmd0_bank % BANKS_PER_GROUP == bank % BANKS_PER_GROUP;
      CMD_DRFM: return phy_cmd0_bank == bank;
      default: ;
    endcase
  return 0;
endfunction

function automatic bit top_maint(int unsigned rank, int unsigned bank);
  return longint'(NCK_PER_CYCLE * cycle) < maint_until[rank][bank] || top_maint_now(rank, bank);
endfunction

// The monitor of perf.svh calls top_account before it applies the commands of the cycle, so
// each watcher sees the bank state that the cycle's commands were chosen from
bit top_bucket_watch = 0;
bit blacklisted_watch = 0;

task automatic top_account();
  if (top_bucket_watch) top_bucket_account();
  if (blacklisted_watch) withdraw_account();
endtask

// Cycle of every bank with a read queued, by what its head's next command waits for
task automatic top_bucket_account();
  bit row_taken = phy_cmd0_valid;
  bit column_taken = phy_cmd1_valid;
  for (int unsigned r = 0; r < RANKS; r++) begin
    int unsigned busy = 0;
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
      waiting_read_t head;
      logic [3:0] phases;
      bit column;
      bit own;
      bit same_rank;
      bit ready;
      if (top_maint_now(r, b)) top_maint_commands[r][b]++;
      if (act_waiting[r][b].size() == 0) begin
        top_ready_history[r][b] = '0;
        continue;
      end
      busy++;
      head = act_waiting[r][b][0];
      if (!act_open[r][b]) begin
        phases = bank_act_phases(r, b) & rank_act_phases(r) & bus_free_phases();
        column = 0;
      end else if (act_row[r][b] == head.row) begin
        phases = bank_rd_phases(r, b) & bus_free_phases(1);
        column = 1;
      end else begin
        phases = bank_pre_phases(r, b) & bus_free_phases();
        column = 0;
      end
      // A slot taken by another bank of the rank counts as lost when the candidate was ready
      // three cycles earlier, as the tree chose, and the other rank's commands never count
      same_rank = column ? phy_cmd1_rank == r : phy_cmd0_rank == r;
      own = same_rank && (column ? phy_cmd1_bank == b : phy_cmd0_bank == b);
      ready = sched_enabled && !top_maint(r, b) && phases != 0;
      if (!sched_enabled) top_banks[r][b].disabled++;
      else if (top_maint(r, b)) top_banks[r][b].maint++;
      else if (phases == 0) top_banks[r][b].timing_wait++;
      else if ((column ? column_taken : row_taken) && !own) begin
        if (same_rank && top_ready_history[r][b][2]) top_banks[r][b].slot_lost++;
        else top_banks[r][b].uncounted++;
      end else top_banks[r][b].counted++;
      top_ready_history[r][b] = {top_ready_history[r][b][1:0], ready};
    end
    if (busy > top_busy_banks_max[r]) top_busy_banks_max[r] = busy;
    top_busy_banks_sum[r] += busy;
  end
  top_samples++;

  // RD of a watched read
  if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD) begin
    int unsigned r = phy_cmd1_rank;
    int unsigned b = phy_cmd1_bank;
    loc_key_t key = loc_key(r, b, act_row[r][b], phy_cmd1_col);
    if (top_reads.exists(key)) begin
      top_read_t read = top_reads[key];
      int unsigned kind = read.listed ? 1 : 0;
      longint unsigned lost = top_banks[r][b].slot_lost - read.slot_lost;
      longint unsigned counted = top_banks[r][b].counted - read.counted + lost;
      longint unsigned waited = cycle - read.arrival;
      longint unsigned bound = top_bound(read.ahead, read.listed ? listed_age_limit : 0);
      if (waited > top_worst_wait[kind]) top_worst_wait[kind] = waited;
      if (lost > top_worst_lost[kind]) top_worst_lost[kind] = lost;

      // A read that met maintenance would need M, which is not computed here
      if (read.maint_at_arrival || top_maint_commands[r][b] != read.maint_commands) begin
        top_skipped[kind]++;
      end else begin
        top_checked[kind]++;
        if (counted > top_worst_counted[kind]) top_worst_counted[kind] = counted;
        if (longint'(counted) - longint'(bound) > top_worst_margin[kind])
          top_worst_margin[kind] = longint'(counted) - longint'(bound);
        if (lost > top_lost_bound(read.ahead)) top_lost_over[kind]++;
        if (counted > bound) begin
          if (top_over[kind] == 0)
            top_first_over[kind] = $sformatf(
                "rank %0d bank %0d row %0d col %0d, arrival in %0d, RD in %0d, %0d reads ahead: %0d counted cycles against B = %0d, of them %0d lost to other banks' commands; not counted %0d waiting for timing, %0d with the slot taken while the candidate was not ready, %0d disabled",
                r, b, act_row[r][b], phy_cmd1_col, read.arrival, cycle, read.ahead, counted,
                bound, lost, top_banks[r][b].timing_wait - read.timing_wait,
                top_banks[r][b].uncounted - read.uncounted, top_banks[r][b].disabled - read.disabled);
          top_over[kind]++;
        end
      end
      top_reads.delete(key);
    end
  end

  // Arrival in the scheduler, with the reads queued ahead in its bank
  if (u_dut.desc_if.rd_valid) begin
    int unsigned r = u_dut.desc_if.rd.rank;
    int unsigned b = u_dut.desc_if.rd.bank;
    loc_key_t key = loc_key(r, b, u_dut.desc_if.rd.row, u_dut.desc_if.rd.col);
    bank_cycles_t now = top_banks[r][b];
    top_reads[key] = '{cycle, act_waiting[r][b].size(), top_listed_lines.exists(key), now.counted,
                       now.slot_lost, now.timing_wait, now.disabled, now.maint, now.uncounted,
                       top_maint_commands[r][b], top_maint(r, b)};
    if (act_waiting[r][b].size() > top_most_ahead) top_most_ahead = act_waiting[r][b].size();
  end
endtask

// A probe line anywhere, or a listed line in one of the highest-numbered banks of either rank
function automatic line_t top_probe_line();
  return line_t'(rand32());
endfunction

function automatic line_t top_listed_line();
  return make_line(rand_below(RANKS), TOP_WATCH_FIRST + rand_below(BANKS_PER_RANK - TOP_WATCH_FIRST),
                   rand_below(65536), rand_below(128));
endfunction

task automatic top_read(int unsigned requester, int unsigned index, line_t line);
  if (requester == TOP_LISTED) top_listed_lines[loc_key_t'(line_to_loc(line))] = 1;
  read_line(req_id(requester, index), line);
endtask

task automatic test_top_bucket_bound(bit slow_set);
  bit          stop = 0;
  int unsigned issued [REQUESTERS];
  int unsigned index [REQUESTERS];
  logic [31:0] ctrl;
  timing_t     slow;
  int unsigned holds = 1;
  string       label = slow_set ? "tFAW 64, tRRD_S 16 nCK" : "default set";

  watchdog_limit = 150_000;
  start();
  set_field(REG_BLACKLIST, BLACKLIST_BL_THRESHOLD, 8, LISTED_THRESHOLD);
  set_field(REG_BLACKLIST, BLACKLIST_BL_INTERVAL, 16, LISTED_INTERVAL);
  listed_age_limit = BL_AGE_RESET;
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_DRFM_ENABLE] = 1'b0;
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  wait_recovered();

  // Refresh is turned off after recovery, so that only RFM can add maintenance to a wait. The
  // holds below clear CTRL.SCHED_ENABLE with commands already chosen, which may still issue, so
  // the bench's check for commands before the enable after a reset is turned off.
  set_refresh(0, 0, ref_postpone);
  recovery_check = 0;
  if (slow_set) begin
    slow = timing_active;
    slow.faw = ACTBOUND_FAW;
    slow.rrd_s = ACTBOUND_RRD;
    if (slow.rrd_l < ACTBOUND_RRD) slow.rrd_l = ACTBOUND_RRD;
    commit_timing(slow);
  end
  wait_rfm_quiet();

  foreach (issued[r]) begin
    issued[r] = 0;
    index[r]  = 0;
  end
  foreach (top_banks[r, b]) top_banks[r][b] = '{default: 0};
  top_reads.delete();
  top_listed_lines.delete();
  foreach (top_maint_commands[r, b]) begin
    top_maint_commands[r][b] = 0;
    top_ready_history[r][b] = '0;
  end
  foreach (top_checked[k]) begin
    top_checked[k] = 0;
    top_skipped[k] = 0;
    top_over[k] = 0;
    top_lost_over[k] = 0;
    top_worst_wait[k] = 0;
    top_worst_lost[k] = 0;
    top_worst_counted[k] = 0;
    top_worst_margin[k] = -1_000_000;
    top_first_over[k] = "";
  end
  foreach (top_busy_banks_max[r]) begin
    top_busy_banks_max[r] = 0;
    top_busy_banks_sum[r] = 0;
  end
  top_samples = 0;
  top_most_ahead = 0;
  model.clear_stats();
  top_bucket_watch = 1;
  top_watch = 1;

  // Hold the scheduler while one read per bank of both ranks queues, so that every bank starts
  // with a read past the top age bucket
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SCHED_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  for (int unsigned r = 0; r < RANKS; r++)
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
      bit listed = b >= TOP_WATCH_FIRST && issued[TOP_LISTED] < TOP_LISTED_DEPTH;
      int unsigned requester = listed ? TOP_LISTED : 1 + (r * BANKS_PER_RANK + b) % TOP_PROBES;
      top_read(requester, index[requester], make_line(r, b, rand_below(65536), rand_below(128)));
      index[requester]++;
      issued[requester]++;
    end
  wait_cycles(TOP_HOLD);
  ctrl[CTRL_SCHED_ENABLE] = 1'b1;
  reg_write(REG_CTRL, ctrl);

  // Then keep every requester at its depth, with the scheduler held again every TOP_PERIOD cycles
  // so that every bank's reads age past the top bucket and compete at once when it resumes
  fork
    while (!stop) begin
      for (int unsigned r = 1; r <= TOP_PROBES; r++)
        if (issued[r] - model.lat_count[r] < TOP_PROBE_DEPTH && u_axi.ar_backlog() < 8) begin
          top_read(r, index[r], top_probe_line());
          index[r]++;
          issued[r]++;
        end
      if (issued[TOP_LISTED] - model.lat_count[TOP_LISTED] < TOP_LISTED_DEPTH &&
          u_axi.ar_backlog() < 8) begin
        top_read(TOP_LISTED, index[TOP_LISTED], top_listed_line());
        index[TOP_LISTED]++;
        issued[TOP_LISTED]++;
      end
      @(posedge clk);
    end
    begin
      longint unsigned begin_cycle = cycle;
      while (cycle - begin_cycle + TOP_PERIOD <= TOP_RUN) begin
        wait_cycles(TOP_PERIOD - TOP_HOLD);
        ctrl[CTRL_SCHED_ENABLE] = 1'b0;
        reg_write(REG_CTRL, ctrl);
        holds++;
        wait_cycles(TOP_HOLD);
        ctrl[CTRL_SCHED_ENABLE] = 1'b1;
        reg_write(REG_CTRL, ctrl);
      end
      stop = 1;
    end
  join
  wait_quiet(60_000);
  top_watch = 0;
  top_bucket_watch = 0;
  recovery_check = 1;

  for (int k = 1; k >= 0; k--)
    $display("RESULT top_bucket_bound (%s): %0d %s reads checked, worst %0d cycles from arrival to RD, worst %0d counted cycles (margin %0d against B), worst %0d slots lost to other banks, %0d reads over B, %0d over (N - 1)(6Q + 7) lost slots",
             label, top_checked[k], k ? "listed" : "unlisted", top_worst_wait[k],
             top_worst_counted[k], top_worst_margin[k], top_worst_lost[k], top_over[k],
             top_lost_over[k]);
  $display("RESULT top_bucket_bound (%s): %0d holds of %0d cycles, %0d listed and %0d unlisted reads not checked because they met an RFM",
           label, holds, TOP_HOLD, top_skipped[1], top_skipped[0]);
  foreach (top_busy_banks_max[r])
    $display("RESULT top_bucket_bound (%s): rank %0d had reads queued in %0.1f banks on average, at most %0d; at most %0d reads ahead in a bank; R latency max %0d cycles for requester %0d",
             label, r, real'(top_busy_banks_sum[r]) / real'(top_samples), top_busy_banks_max[r],
             top_most_ahead, model.lat_max[TOP_LISTED], TOP_LISTED);

  if (top_reads.size() != 0)
    fail($sformatf("%0d reads were never matched to a RD", top_reads.size()));
  else if (top_checked[1] < 50)
    fail($sformatf("only %0d listed reads checked", top_checked[1]));
  else if (top_worst_wait[1] <= TOP_BUCKET_AGE)
    fail("no listed read waited past the top age bucket, so the stimulus missed its state");
  else if (top_over[1] != 0)
    fail($sformatf("%0d listed reads over B, first at %s", top_over[1], top_first_over[1]));
  else if (top_over[0] != 0)
    fail($sformatf("%0d unlisted reads over B, first at %s", top_over[0], top_first_over[0]));
endtask
