// Controller reset while the RAA counts of one rank stand near RAAMMT

// Every bank set of one rank takes row misses with RFM off until a bank is within RAAIMT of
// RAAMMT. We then set RFM_ENABLE, as software would have it in operation, and reset the
// controller at once. The devices keep their counts, so the bench keeps a device count per bank
// from power-up through the reset, stepping by RAAIMT for each covering command. RAAMMT lies
// above 16 x RAAIMT, so the 16 recovery refreshes alone cannot bring such a device count to 0,
// and counters that restarted at 0 would let the device pass RAAMMT once traffic runs again.
//
// After the reset the counters start at 1023 and the RFMs bring them to 0, which RAAIMT 1 does
// exactly, so from then on counter and device count agree. The traffic after it runs with a
// post level of 1 and a short tDRFM, so DRFMs are nearly always pending and the pending RFMs
// wait behind them until a bank reaches RAAMMT and its RFM turns urgent.
//
// With RFM on at RAAIMT 1 the RFMs keep every count far below RAAMMT, so after the recovery the
// counts climb once more with RFM off. The RFMs of the highest set would bring it level with
// the others, so every bank of the rank is filled to RAAIMT below RAAMMT, each read only while
// its bank's count and its reads still waiting for an ACT stay below that level. Setting RFM
// then starts the RFMs of the four sets in turn, a few cycles apart, and a read sent after the
// write rarely gets its ACT in ahead of its own set's RFM. One read of a new row per bank
// therefore waits in the queues with SCHED_ENABLE clear, and one CTRL write sets RFM_ENABLE and
// SCHED_ENABLE together, so the banks outside the set whose RFM is requested take their ACT to
// RAAMMT at once. A refresh that falls due in between lowers every count, and the fill and the
// release are then repeated. Only ACTs with RFM set count as reaching RAAMMT after the reset.
//
// At RAAIMT 1 the recovery RFMs last about 1,000 tRFM, and they are urgent down to RAAMMT.
// reset_raa therefore commits the short tRFM and tDRFM once they are over and sets
// SCHED_ENABLE after that. reset_raa_commit commits them before the RFMs, as software restores
// its registers right after a reset, so the commit meets the whole run of recovery RFMs. A
// commit written during recovery waits for the end of recovery (STATUS.RECOVERY 0 and no rank
// owing more than POSTPONE + 1) and must then end within T_commit. The urgent RFMs do not
// lengthen it, because a rank takes only the command it shows and urgent refreshes meanwhile.
localparam int unsigned RESET_RAA_RAAIMT = 1;
localparam int unsigned RESET_RAA_RAAMMT = 40;
localparam int unsigned RESET_RAA_REFRESH_NCK = 40;
localparam int unsigned RESET_RAA_LEVEL = RESET_RAA_RAAMMT - RESET_RAA_RAAIMT;
localparam int unsigned RESET_RAA_BEFORE_CYCLES = 40_000;
localparam int unsigned RESET_RAA_AFTER_CYCLES = 60_000;
localparam int unsigned RESET_RAA_RFM_CYCLES = 20_000;
localparam int unsigned RESET_RAA_RECOVERY = 60_000;
localparam int unsigned RESET_RAA_ATTEMPTS = 3;
localparam int unsigned RESET_RAA_SETTLE = 20;

bit reset_raa_stop = 0;
int unsigned reset_raa_device[BANKS_PER_RANK];
localparam int unsigned RESET_RAA_FILL_DEPTH = 24;

// Row misses to every bank of the rank until each stands at level by the device count. A read
// waits for an ACT of its bank, counted off from the pins, so no bank passes the level.
task automatic reset_raa_fill(int unsigned rank, int unsigned level, int unsigned cycles,
                              output bit filled);
  int unsigned     waiting[BANKS_PER_RANK];
  int unsigned     next = 0;
  longint unsigned limit_cycle = cycle + cycles;
  bit              stop = 0;
  foreach (waiting[b]) waiting[b] = 0;
  filled = 0;
  fork
    while (!stop) begin
      @(posedge clk);
      if (phy_cmd0_valid === 1'b1 && phy_cmd0_rank == rank && cmd_e'(phy_cmd0_cmd) == CMD_ACT &&
          waiting[phy_cmd0_bank] != 0)
        waiting[phy_cmd0_bank]--;
    end
    begin
      while (!filled && cycle < limit_cycle) begin
        int unsigned bank = next % BANKS_PER_RANK;
        next++;
        filled = 1;
        foreach (reset_raa_device[b]) if (reset_raa_device[b] < level) filled = 0;
        if (reset_raa_device[bank] + waiting[bank] < level &&
            model.outstanding_reads() < RESET_RAA_FILL_DEPTH) begin
          read_line(req_id(next % 4, next / 4), make_line(rank, bank, rand_below(65536), rand_below(128)));
          waiting[bank]++;
        end
        if (next % BANKS_PER_RANK == 0) @(posedge clk);
      end
      wait_quiet(60_000);
      stop = 1;
    end
  join
endtask

// One read of a new row per bank waits with SCHED_ENABLE clear, then RFM_ENABLE and
// SCHED_ENABLE are set in one write. On a tie the rank requests the RFM of the lowest set, so
// the reads of set 3 are sent first and are the oldest.
task automatic reset_raa_release(int unsigned rank);
  logic [31:0] ctrl;
  int unsigned n = 0;
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SCHED_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL with SCHED_ENABLE clear");
  for (int set = BANKS_PER_GROUP - 1; set >= 0; set--)
    for (int unsigned group = 0; group < BANK_GROUPS; group++) begin
      read_line(req_id(n % 4, n / 4),
                make_line(rank, group * BANKS_PER_GROUP + set, rand_below(65536), rand_below(128)));
      n++;
    end
  while (u_axi.ar_backlog() != 0) @(posedge clk);
  wait_cycles(RESET_RAA_SETTLE);
  ctrl[CTRL_RFM_ENABLE] = 1'b1;
  ctrl[CTRL_SCHED_ENABLE] = 1'b1;
  reg_write_taken(REG_CTRL, ctrl, "CTRL with RFM_ENABLE and SCHED_ENABLE");
endtask

// A reset drops the reads in flight with the bench's requests, and their R beats never come.
// feed_reads() counts reads in flight from issued reads and R beats, so the count is brought
// level again after the reset, or it stays at its depth and the feed sends nothing.
task automatic resync_feed_counts();
  string counts = "";
  for (int unsigned req = 0; req < REQUESTERS; req++) begin
    counts = {counts, $sformatf(" %0d", reads_in_flight(req))};
    reads_issued[req] = model.r_beats_by_req[req];
  end
  $display("[%0d] reads in flight by the feed's count after the reset, per requester:%s, now 0",
           cycle, counts);
endtask

task automatic reset_raa_hammer(int unsigned rank, int unsigned cycles);
  int unsigned all_sets[$];
  line_t       lines_0 [$];
  line_t       lines_1 [$];
  line_t       lines_2 [$];
  line_t       lines_3 [$];
  for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) all_sets.push_back(s);
  rfm_lines(lines_0, rank, all_sets, 3000);
  rfm_lines(lines_1, rank, all_sets, 3000);
  rfm_lines(lines_2, rank, all_sets, 3000);
  rfm_lines(lines_3, rank, all_sets, 3000);
  sched_stop = 0;
  fork
    feed_reads(0, 8, lines_0);
    feed_reads(1, 8, lines_1);
    feed_reads(2, 8, lines_2);
    feed_reads(3, 8, lines_3);
    begin
      for (int unsigned i = 0; i < cycles && !reset_raa_stop; i++) @(posedge clk);
      sched_stop = 1;
    end
  join
endtask

// Banks whose RAA counter in the controller differs from the bench's device count. The counter
// must never be below the device count, and after the recovery RFMs the two step together.
function automatic string reset_raa_gaps(int unsigned rank, input int unsigned device[BANKS_PER_RANK]);
  int unsigned above = 0;
  int unsigned below = 0;
  int          widest = 0;
  string       tops = "";
  for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
    int counter = (rank == 0) ? int'(u_dut.u_refresh.g_rank[0].u_raa.raa_q[b])
                              : int'(u_dut.u_refresh.g_rank[RANKS-1].u_raa.raa_q[b]);
    int gap = counter - int'(device[b]);
    if (gap > 0) above++;
    if (gap < 0) below++;
    if (gap > widest || -gap > widest) widest = (gap < 0) ? -gap : gap;
  end
  for (int unsigned s = 0; s < BANKS_PER_GROUP; s++)
    tops = {tops, $sformatf(" %0d", (rank == 0) ? int'(u_dut.u_refresh.g_rank[0].u_raa.set_max_q[s])
                                                : int'(u_dut.u_refresh.g_rank[RANKS-1].u_raa.set_max_q[s]))};
  return $sformatf("%0d banks with the counter above the device count, %0d below, widest gap %0d, highest counter per set%s",
                   above, below, widest, tops);
endfunction

task automatic test_reset_raa(bit commit_in_recovery);
  int unsigned     rank = rand_below(RANKS);
  int unsigned     device       [BANKS_PER_RANK];
  bit              done = 0;
  bit              after = 0;
  bit              climbing = 1;
  bit              level_seen = 0;
  int unsigned     top_before = 0;
  int unsigned     top_at_reset = 0;
  int unsigned     top_after = 0;
  int unsigned     mmt_after = 0;
  int unsigned     acts_after = 0;
  int unsigned     rfm_after = 0;
  int unsigned     over = 0;
  string           over_text = "";
  longint unsigned restore_cycle = 0;
  longint unsigned first_cover_cycle = 0;
  commit_run_t     commit_run = '{default: 0};

  watchdog_limit = 300_000;
  foreach (device[b]) device[b] = 0;

  fork
    // Device counts from slot 0. The first edge of a reset still shows the last command before
    // it, and the outputs are low from then on, so every valid command is counted.
    begin
      while (!done) begin
        @(posedge clk);
        if (phy_cmd0_valid === 1'b1 && phy_cmd0_rank == rank) begin
          cmd_e        cmd = cmd_e'(phy_cmd0_cmd);
          int unsigned bank = phy_cmd0_bank;
          case (cmd)
            CMD_ACT: begin
              if (device[bank] >= RESET_RAA_RAAMMT) begin
                if (over == 0)
                  over_text = $sformatf(
                      "ACT to rank %0d bank %0d in cycle %0d at device count %0d, RAAMMT %0d",
                      rank,
                      bank,
                      cycle,
                      device[bank],
                      RESET_RAA_RAAMMT
                  );
                over++;
              end
              device[bank]++;
              reset_raa_device = device;
              if (device[bank] > top_before && !after) top_before = device[bank];
              if (device[bank] >= RESET_RAA_LEVEL && climbing) begin
                level_seen = 1;
                if (!after) reset_raa_stop = 1;
              end
              if (after) begin
                acts_after++;
                if (device[bank] > top_after) top_after = device[bank];
                if (device[bank] == RESET_RAA_RAAMMT && !climbing) mmt_after++;
              end
            end
            CMD_REFAB, CMD_REFSB, CMD_RFM: begin
              for (int unsigned b = 0; b < BANKS_PER_RANK; b++)
              if (cmd == CMD_REFAB || b % BANKS_PER_GROUP == bank % BANKS_PER_GROUP)
                device[b] = (device[b] > RESET_RAA_RAAIMT) ? device[b] - RESET_RAA_RAAIMT : 0;
              reset_raa_device = device;
              if (after && first_cover_cycle == 0) first_cover_cycle = cycle;
              if (after && cmd == CMD_RFM) rfm_after++;
            end
            default: ;
          endcase
        end
      end
    end

    begin
      timing_t     timing;
      logic [31:0] ctrl;
      start();
      wait_recovered();
      timing = timing_active;
      timing.rfm = 12'(RESET_RAA_REFRESH_NCK);
      timing.drfm = 12'(RESET_RAA_REFRESH_NCK);
      commit_timing(timing);
      reg_write(REG_RAA_CFG, (RESET_RAA_RAAMMT << 16) | RESET_RAA_RAAIMT);
      reg_read(REG_CTRL, ctrl);
      ctrl[CTRL_RFM_ENABLE] = 1'b0;
      reg_write(REG_CTRL, ctrl);

      // Row misses to every set until a bank is near RAAMMT
      reset_raa_stop = 0;
      reset_raa_hammer(rank, RESET_RAA_BEFORE_CYCLES);
      ctrl[CTRL_RFM_ENABLE] = 1'b1;
      reg_write(REG_CTRL, ctrl);
      foreach (device[b]) if (device[b] > top_at_reset) top_at_reset = device[b];

      // Software puts RAA_CFG back within the recovery wait, before the first recovery refresh.
      // The DRAM model follows the timing registers back to their reset values, which recovery
      // runs on.
      fork
        reset_dut(WRDATA_DELAY + 2);
        begin
          wait (rst_n === 1'b0);
          @(posedge clk);
          @(posedge clk);
          u_dram.set_timing(TIMING_DEFAULT);
        end
      join
      after = 1;
      reg_write(REG_RAA_CFG, (RESET_RAA_RAAMMT << 16) | RESET_RAA_RAAIMT);
      restore_cycle = cycle;
      if (commit_in_recovery) begin
        timing_active = TIMING_DEFAULT;
        restore_registers();
        commit_checked(timing, commit_run, RESET_RAA_RECOVERY);
        $display("[%0d] reset_raa: commit in recovery %s", cycle, commit_run_text(commit_run));
        if (commit_run.late)
          fail($sformatf("COMMIT written during recovery did not read 0 within T_commit of the end of recovery: %s",
                         commit_run_text(commit_run)));
        enable_scheduling();
        wait_recovered(RESET_RAA_RECOVERY);
        wait_rfm_quiet();
      end else begin
        timing_active = TIMING_DEFAULT;
        restore_registers();
        wait_recovered(RESET_RAA_RECOVERY);
        wait_rfm_quiet();
        commit_timing(timing);
        enable_scheduling();
      end
      reg_write(REG_POST_LEVEL, 32'd1);

      // Row misses again with RFM off until every bank is near RAAMMT, then one read per bank
      // released with RFM on
      for (int unsigned attempt = 0; attempt < RESET_RAA_ATTEMPTS && mmt_after == 0; attempt++) begin
        reg_read(REG_CTRL, ctrl);
        ctrl[CTRL_RFM_ENABLE] = 1'b0;
        reg_write(REG_CTRL, ctrl);
        climbing = 1;
        resync_feed_counts();
        reset_raa_fill(rank, RESET_RAA_LEVEL, RESET_RAA_AFTER_CYCLES, level_seen);
        if (!level_seen) break;
        $display("[%0d] reset_raa: every bank is at %0d after the reset, one read per bank released with RFM_ENABLE; %s",
                 cycle, RESET_RAA_LEVEL, reset_raa_gaps(rank, device));
        climbing = 0;
        reset_raa_release(rank);
        wait_quiet(60_000);
        $display("[%0d] reset_raa: release %0d reached RAAMMT %0d times", cycle, attempt, mmt_after);
      end
      resync_feed_counts();
      if (level_seen) begin
        $display("[%0d] reset_raa: RFM_ENABLE set; %s", cycle, reset_raa_gaps(rank, device));
        reset_raa_stop = 0;
        fork
          reset_raa_hammer(rank, RESET_RAA_RFM_CYCLES);
          begin
            wait_cycles(RESET_RAA_RFM_CYCLES);
            reset_raa_stop = 1;
          end
        join
      end else begin
        $display("[%0d] reset_raa: the banks did not all reach %0d after the reset; %s", cycle,
                 RESET_RAA_LEVEL, reset_raa_gaps(rank, device));
      end
      $display("[%0d] reset_raa: end of the RFM phase; %s", cycle, reset_raa_gaps(rank, device));
      wait_quiet(60_000);
      done = 1;
    end
  join

  $display(
      "RESULT reset_raa: rank %0d, highest device count %0d before the reset and %0d at it, %0d after it (RAAMMT %0d, RAAIMT %0d), %0d ACT and %0d RFM after the reset, RAAMMT reached %0d times after it",
      rank, top_before, top_at_reset, top_after, RESET_RAA_RAAMMT, RESET_RAA_RAAIMT, acts_after,
      rfm_after, mmt_after);
  if (commit_in_recovery) $display("RESULT reset_raa_commit: %s", commit_run_text(commit_run));
  if (over != 0) fail($sformatf("%0d ACTs at or past RAAMMT by the device count, the first: %s",
                                over, over_text));
  if (first_cover_cycle != 0 && first_cover_cycle <= restore_cycle)
    fail($sformatf("bench fault: the first refresh after the reset (cycle %0d) came before RAA_CFG was restored (cycle %0d)",
                   first_cover_cycle, restore_cycle));
  if (top_at_reset < RESET_RAA_LEVEL)
    fail($sformatf("highest device count %0d at the reset, below %0d, so the stimulus missed its purpose",
                   top_at_reset, RESET_RAA_LEVEL));
  if (mmt_after == 0)
    fail("no bank reached RAAMMT after the reset, so the stimulus missed its purpose");
endtask
