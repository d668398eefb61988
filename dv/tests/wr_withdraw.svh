// A blacklisted read against a WR whose slot keeps turning ineligible under coalescing beats

// A writer sends single beats to one line X of bank 5 (bank group 1) of rank 0, one every
// period cycles, while a read R of a blacklisted requester waits in bank 0 (bank group 0) of the
// same rank. Each beat clears the eligibility of X's slot for a few cycles, so a WR of X that
// was sampled eligible can be chosen over R and then fail to issue. The period and the offset
// of R's AR against the beats are swept, with a random lead that the seed sets. In half of the
// trials a second writer keeps row-miss writes to rank 1 queued, so that the drain does not
// offer R until it is overdue, and R then meets X's WR in the top age bucket. Every trial is checked against the blacklist bound B with
// no read ahead, counted as Scheduling counts cycles, and reports its raw wait too.
localparam int unsigned WD_LISTED = 7;
localparam int unsigned WD_WRITER = 6;
localparam int unsigned WD_FILLER = 5;
localparam int unsigned WD_READ_BANK = 0;
localparam int unsigned WD_WRITE_BANK = 5;
localparam int unsigned WD_FILL_BANK = 9;
localparam int unsigned WD_FILL_LINES = 14;
localparam int unsigned WD_FIRST_PERIOD = 2;
localparam int unsigned WD_LAST_PERIOD = 6;
localparam int unsigned WD_LEAD = 48;
localparam int unsigned WD_FILL_LEAD = 40;
localparam int unsigned WD_LEAD_SPREAD = 16;
localparam int unsigned WD_WR_AGE = 32;
localparam int unsigned WD_TIMEOUT = 6000;

typedef struct {
  longint unsigned ar;
  longint unsigned arrival;
  longint unsigned rd;
  longint unsigned counted;
  longint unsigned lost;
  longint unsigned empty;
  longint unsigned empty_near_beat;
  longint unsigned timing_wait;
  longint unsigned other_rank;
  longint unsigned uncounted;
  int unsigned     beats;
  int unsigned     x_wrs;
  bit              maint;
} withdraw_trial_t;

bit               withdraw_armed;
bit               withdraw_arrived;
bit               withdraw_done;
dram_loc_t        withdraw_loc;
line_t            withdraw_x;
withdraw_trial_t  withdraw_now;
logic [2:0]       withdraw_ready_history;
longint unsigned  withdraw_last_beat;
int unsigned      withdraw_fill_sent;
int unsigned      withdraw_fill_wrs;
longint           withdraw_wr_at [RANKS][GROUPS_PER_RANK];

initial foreach (withdraw_wr_at[r, g]) withdraw_wr_at[r][g] = LONG_AGO;

// WR to RD separation of the rank, CWL + 4 + tWTR_L in the bank group and tWTR_S outside it
function automatic logic [3:0] withdraw_wtr_phases(int unsigned rank, int unsigned bank);
  logic [3:0] phases = '0;
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = 1;
    for (int unsigned g = 0; g < GROUPS_PER_RANK; g++)
      if (t < withdraw_wr_at[rank][g] + longint'(timing_active.cwl) + 64'sd4 +
              longint'((g == bank / BANKS_PER_GROUP) ? timing_active.wtr_l : timing_active.wtr_s))
        phases[p] = 0;
  end
  return phases;
endfunction

function automatic bit withdraw_maint_now(int unsigned rank);
  return phy_cmd0_valid && phy_cmd0_rank == rank &&
      (phy_cmd0_cmd == CMD_REFAB || phy_cmd0_cmd == CMD_REFSB || phy_cmd0_cmd == CMD_RFM ||
       phy_cmd0_cmd == CMD_DRFM);
endfunction

// One cycle of R by what its next command waits for, called from top_account
task automatic withdraw_account();
  int unsigned r = withdraw_loc.rank;
  int unsigned b = withdraw_loc.bank;
  longint column_at = longint'(NCK_PER_CYCLE * cycle) + longint'(phy_cmd1_phase);

  if (withdraw_armed && withdraw_arrived && !withdraw_done) begin
    logic [3:0] phases;
    bit column;
    bit taken;
    bit same_rank;
    bit own;
    bit ready;
    dram_loc_t column_loc;
    if (!act_open[r][b]) begin
      phases = bank_act_phases(r, b) & rank_act_phases(r) & bus_free_phases();
      column = 0;
    end else if (act_row[r][b] == withdraw_loc.row) begin
      phases = bank_rd_phases(r, b) & withdraw_wtr_phases(r, b) & bus_free_phases(1);
      column = 1;
    end else begin
      phases = bank_pre_phases(r, b) & bus_free_phases();
      column = 0;
    end
    taken = column ? phy_cmd1_valid : phy_cmd0_valid;
    same_rank = column ? phy_cmd1_rank == r : phy_cmd0_rank == r;
    own = taken && same_rank && (column ? phy_cmd1_bank == b : phy_cmd0_bank == b);
    if (withdraw_maint_now(r) || longint'(NCK_PER_CYCLE * cycle) < maint_until[r][b])
      withdraw_now.maint = 1;
    ready = sched_enabled && phases != 0;

    if (!ready) withdraw_now.timing_wait++;
    else if (own) withdraw_now.counted++;
    else if (taken && !same_rank) withdraw_now.other_rank++;
    else if (taken && withdraw_ready_history[2]) begin
      withdraw_now.counted++;
      withdraw_now.lost++;
    end else if (taken) begin
      withdraw_now.uncounted++;
    end else begin
      withdraw_now.counted++;
      withdraw_now.empty++;
      if (cycle - withdraw_last_beat <= 6) withdraw_now.empty_near_beat++;
    end
    withdraw_ready_history = {withdraw_ready_history[1:0], ready};

    column_loc.rank = phy_cmd1_rank;
    column_loc.bank = phy_cmd1_bank;
    column_loc.row = phy_cmd1_row;
    column_loc.col = phy_cmd1_col;
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_WR && loc_to_line(column_loc) == withdraw_x)
      withdraw_now.x_wrs++;
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD && phy_cmd1_rank == r && phy_cmd1_bank == b &&
        phy_cmd1_col == withdraw_loc.col && act_row[r][b] == withdraw_loc.row) begin
      withdraw_now.rd = cycle;
      withdraw_done = 1;
    end
  end

  // Beats of the writer, and R's arrival in the scheduler, from the next cycle on
  if (s_axi_wvalid && s_axi_wready && model.next_w_line() == withdraw_x) begin
    withdraw_last_beat = cycle;
    if (withdraw_arrived && !withdraw_done) withdraw_now.beats++;
  end
  if (withdraw_armed && !withdraw_arrived && u_dut.desc_if.rd_valid &&
      u_dut.desc_if.rd.rank == withdraw_loc.rank && u_dut.desc_if.rd.bank == withdraw_loc.bank &&
      u_dut.desc_if.rd.row == withdraw_loc.row && u_dut.desc_if.rd.col == withdraw_loc.col) begin
    withdraw_arrived = 1;
    withdraw_now.arrival = cycle;
    withdraw_ready_history = '0;
  end
  if (phy_cmd1_valid && phy_cmd1_cmd == CMD_WR) begin
    withdraw_wr_at[phy_cmd1_rank][phy_cmd1_bank/BANKS_PER_GROUP] = column_at;
    if (phy_cmd1_rank == 1 && phy_cmd1_bank == WD_FILL_BANK) withdraw_fill_wrs++;
  end
endtask

// B at Q = 0 for the programmed age limits, N banks of a rank
function automatic longint unsigned withdraw_bound(int unsigned bl_age, int unsigned rd_age);
  int unsigned top_age = (rd_age > TOP_BUCKET_AGE) ? rd_age : TOP_BUCKET_AGE;
  longint unsigned overdue = (top_age + 2 > bl_age) ? top_age + 2 - bl_age : 0;
  return bl_age + overdue + (5 + BANKS_PER_RANK - 1) * 7;
endfunction

task automatic test_wr_withdraw_blacklisted();
  int unsigned     bl_age = BL_AGE_RESET;
  int unsigned     rd_age = READ_AGE_RESET & 12'hFFF;
  longint unsigned bound = withdraw_bound(bl_age, rd_age);
  logic     [31:0] ctrl;
  logic     [31:0] status;
  int unsigned     trials = 0;
  int unsigned     checked = 0;
  int unsigned     unlisted = 0;
  int unsigned     met_maint = 0;
  int unsigned     over = 0;
  int unsigned     timeouts = 0;
  int unsigned     with_beats = 0;
  int unsigned     drains_before;
  int unsigned     drains_after;
  withdraw_trial_t worst_counted;
  withdraw_trial_t worst_raw;
  longint unsigned empty_total = 0;
  longint unsigned empty_near_total = 0;
  longint unsigned lost_total = 0;
  string           first_over = "";
  int unsigned     index = 0;

  watchdog_limit = 400_000;
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_RFM_ENABLE] = 1'b0;
  ctrl[CTRL_DRFM_ENABLE] = 1'b0;
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  wait_rfm_quiet();
  set_field(REG_BLACKLIST, BLACKLIST_BL_THRESHOLD, 8, 2);
  set_field(REG_BLACKLIST, BLACKLIST_BL_INTERVAL, 16, 16'hFFFF);
  set_field(REG_SCHED_WM, 16, 12, WD_WR_AGE);
  reg_write(REG_BL_AGE, bl_age);
  reg_field(REG_CNT_DRAIN, 0, 16, drains_before);
  worst_counted = '{default: 0};
  worst_raw = '{default: 0};
  top_watch = 1;
  blacklisted_watch = 1;

  for (int unsigned fill = 0; fill < 2; fill++)
    for (int unsigned period = WD_FIRST_PERIOD; period <= WD_LAST_PERIOD; period++)
      for (int unsigned offset = 0; offset < period && !verdict_given; offset++) begin
        bit stop = 0;
        bit listed_before;
        bit listed_after;
        longint unsigned begin_cycle;
        int unsigned beat = 0;
        withdraw_trial_t trial;
        line_t read_line_r;

        trials++;
        withdraw_x = make_line(0, WD_WRITE_BANK, 5000 + trials, (3 * trials) % 128);
        read_line_r = make_line(0, WD_READ_BANK, 6000 + trials, (7 * trials) % 128);
        withdraw_loc = line_to_loc(read_line_r);

        // List the requester with reads of its own to rank 1, taken back to back
        for (int unsigned n = 0; n < 3; n++)
          read_line(req_id(WD_LISTED, index++), make_line(1, 20 + n, 7000 + trials, n));
        wait_quiet();
        reg_read(REG_STATUS, status);
        listed_before = status[STATUS_BLACKLIST+WD_LISTED];

        withdraw_now = '{default: 0};
        withdraw_arrived = 0;
        withdraw_done = 0;
        withdraw_last_beat = 0;
        withdraw_fill_sent = 0;
        withdraw_fill_wrs = 0;
        withdraw_armed = 1;
        begin_cycle = cycle;
        fork
          // X's beats, the first full and then partial and full in turn
          begin
            if (fill == 1) wait_cycles(WD_FILL_LEAD);
            while (!stop) begin
              if (u_axi.aw_backlog() < 2 && u_axi.w_queue.size() < 2) begin
                write_line(req_id(WD_WRITER, index++), withdraw_x, random_data(),
                           (beat % 2 == 1) ? random_strb() : STRB_FULL);
                beat++;
              end
              wait_cycles(period);
            end
          end

          // Row misses to one bank of rank 1 keep more than WQ_LOW lines queued, counted to their
          // WRs, so the drain runs to WR_MAX and a write stays eligible at a queue head meanwhile
          if (fill == 1)
            while (!stop) begin
              if (u_axi.aw_backlog() < 2 && withdraw_fill_sent - withdraw_fill_wrs < WD_FILL_LINES) begin
                write_line(req_id(WD_FILLER, index++),
                           make_line(1, WD_FILL_BANK, 8000 + rand_below(4000), rand_below(128)),
                           random_data());
                withdraw_fill_sent++;
              end
              @(posedge clk);
            end

          // R, at its offset against the beats once X's slot has aged into a drain
          begin
            wait_cycles(WD_LEAD + offset + (fill ? WD_FILL_LEAD : 0) + rand_below(WD_LEAD_SPREAD));
            read_line(req_id(WD_LISTED, index++), read_line_r);
            wait_ar_handshake(withdraw_now.ar);
            while (!withdraw_done && cycle - begin_cycle < WD_TIMEOUT) @(posedge clk);
            stop = 1;
          end
        join
        withdraw_armed = 0;
        wait_quiet();
        reg_read(REG_STATUS, status);
        listed_after = status[STATUS_BLACKLIST+WD_LISTED];
        wait_host_idle();
        trial = withdraw_now;

        if (!withdraw_done) begin
          timeouts++;
          if (first_over == "")
            first_over = $sformatf("trial %0d (period %0d, offset %0d, %s): no RD within %0d cycles",
                                   trials, period, offset, fill ? "rank-1 writes" : "X alone",
                                   WD_TIMEOUT);
          continue;
        end
        if (trial.beats != 0) with_beats++;
        empty_total += trial.empty;
        empty_near_total += trial.empty_near_beat;
        lost_total += trial.lost;
        if (trial.rd - trial.ar > worst_raw.rd - worst_raw.ar) worst_raw = trial;
        if (!listed_before || !listed_after) begin
          unlisted++;
          continue;
        end
        if (trial.maint) begin
          met_maint++;
          continue;
        end
        checked++;
        if (trial.counted > worst_counted.counted) worst_counted = trial;
        if (trial.counted > bound) begin
          if (over == 0)
            first_over = $sformatf(
                "trial %0d (period %0d, offset %0d, %s): AR handshake %0d, arrival %0d, RD %0d, %0d counted cycles against B = %0d, of them %0d with the column or row slot empty and %0d lost to other banks, %0d not counted for timing, %0d for the other rank, %0d with the slot taken while R was not ready, %0d beats of X accepted meanwhile, %0d WRs of X",
                trials, period, offset, fill ? "rank-1 writes" : "X alone", trial.ar,
                trial.arrival, trial.rd, trial.counted, bound, trial.empty, trial.lost,
                trial.timing_wait, trial.other_rank, trial.uncounted, trial.beats, trial.x_wrs);
          over++;
        end
      end
  top_watch = 0;
  blacklisted_watch = 0;
  reg_field(REG_CNT_DRAIN, 0, 16, drains_after);

  $display("RESULT wr_withdraw_blacklisted: %0d trials, %0d checked against B = %0d counted cycles (Q = 0, BL_AGE_LIMIT %0d, RD_AGE_LIMIT %0d), %0d over B, %0d without an RD in %0d cycles, %0d not listed throughout, %0d met maintenance, %0d with beats of X accepted while R waited, %0d drains",
           trials, checked, bound, bl_age, rd_age, over, timeouts, WD_TIMEOUT, unlisted, met_maint,
           with_beats, drains_after - drains_before);
  $display("RESULT wr_withdraw_blacklisted: worst counted wait %0d cycles (raw %0d from the AR handshake, %0d from arrival; %0d empty slot cycles, %0d of them within 6 cycles of a beat of X; %0d beats of X, %0d WRs of X meanwhile)",
           worst_counted.counted, worst_counted.rd - worst_counted.ar,
           worst_counted.rd - worst_counted.arrival, worst_counted.empty,
           worst_counted.empty_near_beat, worst_counted.beats, worst_counted.x_wrs);
  $display("RESULT wr_withdraw_blacklisted: worst raw wait %0d cycles from the AR handshake (%0d from arrival, %0d counted), over all trials %0d empty slot cycles with R ready (%0d within 6 cycles of a beat of X) and %0d slots lost to other banks",
           worst_raw.rd - worst_raw.ar, worst_raw.rd - worst_raw.arrival, worst_raw.counted,
           empty_total, empty_near_total, lost_total);

  if (over != 0 || timeouts != 0)
    fail($sformatf("%0d trials over B and %0d without an RD, first %s", over, timeouts,
                   first_over));
  else if (checked < trials / 2)
    fail($sformatf("only %0d of %0d trials checked (%0d not listed throughout, %0d met maintenance)",
                   checked, trials, unlisted, met_maint));
  else if (with_beats < trials / 2)
    fail($sformatf("beats of X were accepted during R's wait in only %0d of %0d trials, so the stimulus missed",
                   with_beats, trials));
  else if (drains_after == drains_before)
    fail("no write drain started, so X's WR was never offered against R");
endtask
