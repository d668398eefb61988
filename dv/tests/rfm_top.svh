// RFM under row misses to one bank set, with refresh deadlines falling on pending RFMs

localparam int unsigned RFM_TEST_RAAIMT = 8;
localparam int unsigned RFM_TEST_RAAMMT = 9;
localparam int unsigned RFM_TEST_POSTPONE = 0;
localparam int unsigned RFM_TEST_ONE_SET_CYCLES = 12_000;
localparam int unsigned RFM_TEST_ALL_SET_CYCLES = 12_000;

// Reads of random rows in the given bank sets of one rank
function automatic void rfm_lines(ref line_t lines[$], input int unsigned rank,
                                  input int unsigned sets[$], input int unsigned count);
  lines.delete();
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned set = sets[rand_below(sets.size())];
    int unsigned group = rand_below(BANK_GROUPS);
    lines.push_back(make_line(
                    rank, group * BANKS_PER_GROUP + set, rand_below(65536), rand_below(128)));
  end
endfunction

task automatic rfm_hammer(int unsigned rank, int unsigned sets[$], int unsigned cycles);
  line_t lines_0[$];
  line_t lines_1[$];
  line_t lines_2[$];
  line_t lines_3[$];
  rfm_lines(lines_0, rank, sets, 3000);
  rfm_lines(lines_1, rank, sets, 3000);
  rfm_lines(lines_2, rank, sets, 3000);
  rfm_lines(lines_3, rank, sets, 3000);
  sched_stop = 0;
  fork
    feed_reads(0, 8, lines_0);
    feed_reads(1, 8, lines_1);
    feed_reads(2, 8, lines_2);
    feed_reads(3, 8, lines_3);
    begin
      wait_cycles(cycles);
      sched_stop = 1;
    end
  join
  wait_quiet(60_000);
  sched_stop = 0;
endtask

task automatic test_rfm_top();
  int unsigned     rank = rand_below(RANKS);
  int unsigned     set = rand_below(BANKS_PER_GROUP);
  int unsigned     one_set                           [             $];
  int unsigned     all_sets                          [             $];
  int unsigned     raa                               [BANKS_PER_RANK];
  int unsigned     rfm_count = 0;
  int unsigned     rfm_urgent = 0;
  int unsigned     rfm_at_deadline = 0;
  int unsigned     mmt_reached                       [             3];
  int unsigned     cnt_rfm;
  longint unsigned refab_cycles                      [         RANKS] [$];
  longint unsigned refi_cycles;
  longint unsigned end_cycle;
  longint unsigned limit_cycle;
  int unsigned     rfm_early = 0;
  string           rfm_early_text;

  watchdog_limit = 150_000;
  start(0);
  reg_write(REG_RAA_CFG, (RFM_TEST_RAAMMT << 16) | RFM_TEST_RAAIMT);
  log_enable = 1;
  init_phy();
  refi_cycles = timing_active.refi / NCK_PER_CYCLE;

  // The lower limit goes in once the reset count is paid, so it never stands below the count
  wait_recovered(40_000);
  set_refresh(1, 0, RFM_TEST_POSTPONE);
  limit_cycle = cycle;

  // One bank set for a seeded time, so that the end of the phase falls anywhere against the
  // refresh schedule. Then every set of the rank, so that sets whose RFM the rank does not show
  // yet climb to RAAMMT while another set's RFM is held. A pending RFM is shown only when no
  // DRFM is pending, and with row misses alone the rank shows each set's RFM soon after its
  // first bank reaches RAAIMT. The second phase therefore runs at a post level of 1, so that
  // every ACT posts a DRFM and the DRFMs hold the pending RFMs back until a bank of a set that
  // is not requested reaches RAAMMT.
  one_set.push_back(set);
  for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) all_sets.push_back(s);
  log_mark = 1;
  rfm_hammer(rank, one_set, RFM_TEST_ONE_SET_CYCLES + rand_below(RFM_TEST_ONE_SET_CYCLES));
  log_mark = 2;
  reg_write(REG_POST_LEVEL, 32'd1);
  rfm_hammer(rank, all_sets, RFM_TEST_ALL_SET_CYCLES);
  log_mark = 0;

  // Every RAA count falls below RAAIMT once the traffic stops
  wait_cycles(2000);
  end_cycle  = cycle;
  log_enable = 0;
  reg_field(REG_CNT_RFM, 0, 16, cnt_rfm);

  // Reference RAA counts from the command log. The reset came before the DRAM
  // was initialized, so the counters start at 0.
  foreach (raa[b]) raa[b] = 0;
  foreach (mmt_reached[i]) mmt_reached[i] = 0;
  foreach (cmd_log[i]) begin
    cmd_entry_t entry = cmd_log[i];
    if (entry.cmd == CMD_REFAB) refab_cycles[entry.rank].push_back(entry.cycle);
    if (entry.cmd == CMD_RFM) rfm_count++;
    if (entry.rank != rank) continue;
    case (entry.cmd)
      CMD_ACT: begin
        if (raa[entry.bank] >= RFM_TEST_RAAMMT)
          fail($sformatf(
               "ACT to rank %0d bank %0d in cycle %0d at RAA count %0d, RAAMMT %0d",
               rank,
               entry.bank,
               entry.cycle,
               raa[entry.bank],
               RFM_TEST_RAAMMT
               ));
        if (raa[entry.bank] < 1023) raa[entry.bank]++;
        if (raa[entry.bank] == RFM_TEST_RAAMMT) mmt_reached[entry.mark]++;
      end
      CMD_REFAB, CMD_REFSB, CMD_RFM: begin
        int unsigned highest = 0;
        for (int unsigned b = 0; b < BANKS_PER_RANK; b++)
        if (entry.cmd == CMD_REFAB || b % BANKS_PER_GROUP == entry.bank % BANKS_PER_GROUP) begin
          if (raa[b] > highest) highest = raa[b];
          raa[b] = (raa[b] > RFM_TEST_RAAIMT) ? raa[b] - RFM_TEST_RAAIMT : 0;
        end
        if (entry.cmd == CMD_RFM) begin
          if (highest < RFM_TEST_RAAIMT) begin
            if (rfm_early == 0) begin
              rfm_early_text = $sformatf(
                  "RFM of rank %0d set %0d in cycle %0d with its highest RAA count at %0d, RAAIMT %0d",
                  rank,
                  entry.bank % BANKS_PER_GROUP,
                  entry.cycle,
                  highest,
                  RFM_TEST_RAAIMT
              );
              $display("%s, after these maintenance commands and ACTs to the set:", rfm_early_text);
              foreach (cmd_log[j]) begin
                if (j >= i) break;
                if (cmd_log[j].rank != rank || cmd_log[j].cycle + 600 < entry.cycle) continue;
                if (cmd_log[j].cmd == CMD_ACT &&
                    cmd_log[j].bank % BANKS_PER_GROUP != entry.bank % BANKS_PER_GROUP)
                  continue;
                if (cmd_log[j].cmd inside {CMD_ACT, CMD_REFAB, CMD_RFM, CMD_DRFM})
                  $display(
                      "  cycle %0d %s bank %0d",
                      cmd_log[j].cycle,
                      cmd_log[j].cmd.name(),
                      cmd_log[j].bank
                  );
              end
            end
            rfm_early++;
          end
          if (highest >= RFM_TEST_RAAMMT) rfm_urgent++;
        end
      end
      default: ;
    endcase
  end
  foreach (raa[b])
    if (raa[b] >= RFM_TEST_RAAIMT)
      fail($sformatf(
           "rank %0d bank %0d keeps RAA count %0d, RAAIMT %0d, 2000 cycles after the traffic",
           rank,
           b,
           raa[b],
           RFM_TEST_RAAIMT
           ));

  // Owed refreshes per rank, those owed at reset and one more per tREFI from the PHY's
  // initialization, at the due points after the limit was lowered
  for (int unsigned r = 0; r < RANKS; r++) begin
    int unsigned paid = 0;
    for (longint unsigned due = 1; init_cycle + due * refi_cycles <= end_cycle; due++) begin
      longint unsigned due_cycle = init_cycle + due * refi_cycles;
      if (due_cycle <= limit_cycle) continue;
      while (paid < refab_cycles[r].size() && refab_cycles[r][paid] <= due_cycle) paid++;
      if (reset_owed + due > paid + RFM_TEST_POSTPONE + 1)
        fail($sformatf(
             "rank %0d owes %0d refreshes after due point %0d (cycle %0d), POSTPONE %0d",
             r,
             reset_owed + due - paid,
             due,
             due_cycle,
             RFM_TEST_POSTPONE
             ));
    end
  end

  // A due refresh is urgent at once at POSTPONE 0. Between the due point and its REFab the
  // rank issues at most the one RFM that it held at the deadline.
  for (longint unsigned due = 1; init_cycle + due * refi_cycles <= end_cycle; due++) begin
    longint unsigned due_cycle = init_cycle + due * refi_cycles;
    int unsigned     rfms = 0;
    bit              refreshed = 0;
    if (due_cycle <= limit_cycle) continue;
    foreach (cmd_log[i]) begin
      if (cmd_log[i].cycle <= due_cycle || cmd_log[i].rank != rank) continue;
      if (cmd_log[i].cmd == CMD_REFAB) begin
        refreshed = 1;
        break;
      end
      if (cmd_log[i].cmd == CMD_RFM) rfms++;
    end
    if (!refreshed) continue;
    if (rfms != 0) rfm_at_deadline++;
    if (rfms > 1)
      fail($sformatf(
           "%0d RFMs of rank %0d between due point %0d (cycle %0d) and its REFab",
           rfms,
           rank,
           due,
           due_cycle
           ));
  end

  $display(
      "RESULT rfm_top: rank %0d set %0d, %0d RFM (%0d with a bank at RAAMMT, %0d with none at RAAIMT), CNT_RFM %0d, %0d refresh deadlines on a held RFM, RAAMMT reached %0d times on one set and %0d on all sets",
      rank, set, rfm_count, rfm_urgent, rfm_early, cnt_rfm, rfm_at_deadline, mmt_reached[1],
      mmt_reached[2]);
  if (cnt_rfm != rfm_count || cnt_rfm != u_dram.cnt_rfm)
    fail($sformatf(
         "CNT_RFM %0d, %0d RFM in the command log, %0d in the DRAM model",
         cnt_rfm,
         rfm_count,
         u_dram.cnt_rfm
         ));
  if (rfm_early != 0)
    fail($sformatf(
         "%0d RFMs with no bank of their set at RAAIMT, the first: %s", rfm_early, rfm_early_text));
  if (rfm_count == 0) fail("no RFM issued under row misses to one bank set");
  if (rfm_at_deadline == 0)
    fail("no refresh deadline fell on a held RFM, so the stimulus missed its purpose");
  if (mmt_reached[2] == 0)
    fail("no bank reached RAAMMT on all bank sets, so the stimulus missed its purpose");
endtask
