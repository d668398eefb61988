// Full ties between the two ranks' column finalists (design review R129)

// Rank 0 streams row-hit reads across its bank groups, one RD every tCCD_S (2 cycles) at phase 0,
// while a rank-1 read R1 whose RD has no auto-precharge (R2 hits its row behind it) waits. Every
// read is queued while CTRL.SCHED_ENABLE is clear and ages into the top bucket first, so all
// finalists have equal priority. R1's bank offers the RD every third cycle, so its offers fall
// in the stream's cycles and between them in turn. By Scheduling in the interface specification
// an offer in a stream cycle is a full tie, which goes to the rank that did not win the last one, and
// R1 then issues at its next offer, between two of the stream's RDs.
//
// Rounds differ in the number of older rank-1 reads of other rows in R1's bank. The last of them
// issues between two stream RDs and moves the stream onto its own parity, and R1's ACT follows
// its ACT by tRC. At the default tRC of 29 cycles R1's first legal offer then always lands in a
// stream cycle, so every other group of rounds runs at tRC 30 cycles (tRAS 81 and tRC 120 nCK),
// where it lands between two stream RDs and R1 goes at once.
localparam int unsigned TIE_ROUNDS = 12;
localparam int unsigned TIE_STREAM_BANKS = 8;
localparam int unsigned TIE_STREAM_DEPTH = 7;
localparam int unsigned TIE_SETTLE = 150;
localparam int unsigned TIE_LEADS = 3;
localparam int unsigned TIE_EVEN_RAS = 81;
localparam int unsigned TIE_EVEN_RC = 120;

// From the cycle in which tRCD of R1's ACT is met at phase 0: the first offer comes within 2
// cycles and the next one 3 cycles after it
localparam int unsigned TIE_BOUND = 2 + 3;

typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  int unsigned     rank;
  int unsigned     bank;
  int unsigned     row;
  int unsigned     col;
  int unsigned     phase;
} tie_entry_t;

bit         tie_log_enable = 0;
tie_entry_t tie_log [$];

always @(posedge clk) begin
  if (rst_n && tie_log_enable) begin
    if (phy_cmd0_valid)
      tie_log.push_back('{cycle, cmd_e'(phy_cmd0_cmd), phy_cmd0_rank, phy_cmd0_bank, phy_cmd0_row,
                          phy_cmd0_col, phy_cmd0_phase});
    if (phy_cmd1_valid)
      tie_log.push_back('{cycle, cmd_e'(phy_cmd1_cmd), phy_cmd1_rank, phy_cmd1_bank, phy_cmd1_row,
                          phy_cmd1_col, phy_cmd1_phase});
  end
end

typedef struct {
  longint unsigned cycle;
  int unsigned     phase;
  int unsigned     bank;
  int unsigned     col;
  longint unsigned act_cycle;
  longint unsigned act_nck;
  int unsigned     lost;
  int unsigned     ties;
  longint unsigned first_lost;
  string           lost_at;
} tie_rd_t;

function automatic longint tie_nck(tie_entry_t e);
  return longint'(e.cycle) * NCK_PER_CYCLE + longint'(e.phase);
endfunction

// Earliest nCK at which a RD of this rank and bank could go in cycle `at`, from the commands
// before that cycle. Only reads are in these tests, so tRCD, tCCD, the rank turnaround on the
// data bus and the command bus are the rules that apply.
function automatic longint tie_rd_earliest(int unsigned rank, int unsigned bank, longint unsigned at);
  longint earliest = longint'(at) * NCK_PER_CYCLE;
  foreach (tie_log[i]) begin
    tie_entry_t e = tie_log[i];
    longint     t = tie_nck(e);
    longint     bound = t + 2;
    if (e.cycle >= at) break;
    if (e.cmd == CMD_ACT && e.rank == rank && e.bank == bank) bound = t + longint'(timing_active.rcd);
    if (e.cmd == CMD_RD && e.rank == rank)
      bound = t + longint'((e.bank / BANKS_PER_GROUP == bank / BANKS_PER_GROUP) ? timing_active.ccd_l :
                                                                                timing_active.ccd_s);
    if (e.cmd == CMD_RD && e.rank != rank)
      bound = t + longint'(BURST_NCK) + longint'(timing_active.rank_turn);
    if (bound > earliest) earliest = bound;
  end
  return earliest;
endfunction

// Every RD of `rank` with the contests it lost. A RD without auto-precharge that is rejected is
// offered again exactly three cycles later while nothing else holds its bank, so its offers are
// taken as the cycles 3, 6, 9 ... before its RD, back to the fifth cycle after its bank's ACT or
// last column command. An offer is a lost contest when the RD had a legal phase there and the
// other rank's RD took the slot, and a full tie when both had the same earliest phase.
task automatic tie_rank_rds(int unsigned rank, ref tie_rd_t rds[$]);
  rds.delete();
  foreach (tie_log[i]) begin
    tie_entry_t      e = tie_log[i];
    tie_rd_t         rd;
    longint unsigned first_offer = 0;
    longint unsigned rank_last = 0;
    bit              found_act = 0;

    if (e.cmd != CMD_RD || e.rank != rank) continue;
    for (int j = i - 1; j >= 0; j--) begin
      tie_entry_t p = tie_log[j];
      if (p.rank != rank) continue;
      if (p.cycle < e.cycle && rank_last == 0 && (p.cmd == CMD_RD || p.cmd == CMD_WR))
        rank_last = p.cycle;
      if (p.bank != e.bank) continue;
      if ((p.cmd == CMD_RD || p.cmd == CMD_WR) && first_offer == 0) first_offer = p.cycle + 5;
      if (p.cmd == CMD_ACT) begin
        found_act = 1;
        rd.act_cycle = p.cycle;
        rd.act_nck = longint'(tie_nck(p));
        if (first_offer == 0) first_offer = p.cycle + 5;
        break;
      end
    end
    rd.cycle = e.cycle;
    rd.phase = e.phase;
    rd.bank = e.bank;
    rd.col = e.col;
    rd.lost = 0;
    rd.ties = 0;
    rd.first_lost = 0;
    rd.lost_at = "";
    if (!found_act) begin
      rd.act_cycle = 0;
      rd.act_nck = 0;
    end

    for (longint offer = longint'(e.cycle) - 3; found_act && offer >= longint'(first_offer) &&
         offer > longint'(rank_last); offer -= 3) begin
      longint earliest = tie_rd_earliest(rank, e.bank, longint'(offer));
      if (earliest > offer * NCK_PER_CYCLE + 3) continue;
      foreach (tie_log[j]) begin
        tie_entry_t o = tie_log[j];
        if (o.cycle != offer || o.cmd != CMD_RD || o.rank == rank) continue;
        rd.lost++;
        rd.first_lost = o.cycle;
        if (tie_nck(o) == earliest) begin
          rd.ties++;
          rd.lost_at = {$sformatf(" %0d (tie)", tie_nck(o)), rd.lost_at};
        end else begin
          rd.lost_at = {$sformatf(" %0d (phase)", tie_nck(o)), rd.lost_at};
        end
      end
    end
    rds.push_back(rd);
  end
endtask

function automatic int unsigned tie_rank0_rds(longint unsigned first, longint unsigned last);
  int unsigned count = 0;
  foreach (tie_log[i])
    if (tie_log[i].cmd == CMD_RD && tie_log[i].rank == 0 && tie_log[i].cycle >= first &&
        tie_log[i].cycle < last)
      count++;
  return count;
endfunction

// Rank 0 has a RD at phase 0 in every other cycle from `first` to `last`
function automatic bit tie_stream_held(longint unsigned first, longint unsigned last);
  bit phase0 [longint unsigned];
  bit held = 0;
  foreach (tie_log[i])
    if (tie_log[i].cmd == CMD_RD && tie_log[i].rank == 0 && tie_log[i].phase == 0)
      phase0[tie_log[i].cycle] = 1;
  for (int unsigned parity = 0; parity < 2; parity++) begin
    bit every = 1;
    for (longint unsigned x = first; x <= last; x++)
      if (x % 2 == parity && !phase0.exists(x)) every = 0;
    if (every) held = 1;
  end
  return held;
endfunction

task automatic test_rank_tie_alternate();
  logic    [31:0] ctrl;
  timing_t        base_timing;
  timing_t        even_timing;
  int unsigned    reached = 0;
  int unsigned    tied = 0;
  int unsigned    alone = 0;
  int unsigned    won = 0;
  int unsigned    late = 0;
  string          first_late = "";

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);
  wait_rfm_quiet();
  base_timing = timing_active;
  even_timing = timing_active;
  even_timing.ras = 8'(TIE_EVEN_RAS);
  even_timing.rc = 8'(TIE_EVEN_RC);

  // No requester may be listed by the stream's run of grants
  reg_write_taken(REG_BLACKLIST, (BLACKLIST_RESET & ~32'hFF) | 32'hFF, "BLACKLIST threshold");

  for (int unsigned round = 0; round < TIE_ROUNDS; round++) begin
    int unsigned lead = 1 + round % TIE_LEADS;
    bit even_rc = (round / TIE_LEADS) % 2 == 1;
    int unsigned group = round % BANK_GROUPS;
    int unsigned tie_bank = group * BANKS_PER_GROUP + 1;
    int unsigned row_base = 200 + 16 * round;
    int unsigned r1_col = 5;
    int unsigned stream_index = 0;
    tie_rd_t rds[$];
    tie_rd_t r1;
    bit found_r1 = 0;
    longint unsigned legal;
    longint unsigned lead_done = 0;
    bit held;

    if (even_rc && timing_active != even_timing) commit_timing(even_timing);
    if (!even_rc && timing_active != base_timing) commit_timing(base_timing);

    reg_read(REG_CTRL, ctrl);
    ctrl[CTRL_SCHED_ENABLE] = 1'b0;
    reg_write_taken(REG_CTRL, ctrl, "CTRL.SCHED_ENABLE clear");
    wait_cycles(10);

    // Older rank-1 reads, then R1 and R2, then the rank-0 stream
    for (int unsigned l = 0; l < lead; l++)
      read_line(req_id(6, l), make_line(1, tie_bank, row_base + 1 + l, 9));
    read_line(req_id(1, 0), make_line(1, tie_bank, row_base, r1_col));
    read_line(req_id(1, 1), make_line(1, tie_bank, row_base, r1_col + 1));
    for (int unsigned depth = 0; depth < TIE_STREAM_DEPTH; depth++)
      for (int unsigned g = 0; g < TIE_STREAM_BANKS; g++) begin
        read_line(req_id(2 + stream_index % 4, stream_index / 4),
                  make_line(0, g * BANKS_PER_GROUP + round % BANKS_PER_GROUP, row_base, 20 + depth));
        stream_index++;
      end
    while (u_axi.ar_backlog() != 0) @(posedge clk);
    wait_cycles(TIE_SETTLE);

    tie_log.delete();
    tie_log_enable = 1;
    ctrl[CTRL_SCHED_ENABLE] = 1'b1;
    reg_write_taken(REG_CTRL, ctrl, "CTRL.SCHED_ENABLE set");
    wait_quiet();
    tie_log_enable = 0;

    tie_rank_rds(1, rds);
    foreach (rds[i]) begin
      if (rds[i].bank == tie_bank && rds[i].col == r1_col && !found_r1) begin
        found_r1 = 1;
        r1 = rds[i];
      end
      if (rds[i].bank == tie_bank && rds[i].col != r1_col && rds[i].col != r1_col + 1)
        lead_done = rds[i].cycle;
    end
    if (!found_r1 || r1.act_cycle == 0) begin
      fail($sformatf("round %0d: no ACT or RD of R1 in rank 1 bank %0d", round, tie_bank));
      return;
    end

    // R1 may go at phase 0 of this cycle as far as its own tRCD goes
    legal = (r1.act_nck + timing_active.rcd + 3) / NCK_PER_CYCLE;

    // The case holds while rank 0 has a phase-0 RD in every other cycle from the cycle before
    // R1 was legal and no older rank-1 read is left
    held = lead_done < legal && tie_stream_held(legal - 1, (r1.cycle - 1 < legal + TIE_BOUND) ?
                                                 r1.cycle - 1 : legal + TIE_BOUND);
    $display("rank_tie: round %0d, %0d reads ahead, tRC %0d nCK: R1 ACT %0d, legal from %0d, RD %0d.%0d, %0d contests lost (%0d full ties) at nCK%s, stream %s",
             round, lead, timing_active.rc, r1.act_cycle, legal, r1.cycle, r1.phase, r1.lost,
             r1.ties, r1.lost_at, held ? string'("held") : string'("not held"));
    if (!held) continue;
    reached++;
    if (r1.ties != 0) tied++;
    if (r1.lost == 0) alone++;

    // Full ties won by R1 at its first contest are counted for the log only
    if (r1.lost == 0 && r1.phase == 0 && tie_rank0_rds(r1.cycle - 2, r1.cycle - 1) != 0) won++;

    if (r1.cycle > legal + TIE_BOUND || r1.lost > 1) begin
      late++;
      if (first_late == "")
        first_late = $sformatf(
            "round %0d: R1's RD in cycle %0d, %0d cycles after it was legal at phase 0 in cycle %0d, after %0d lost contests, with rank 0 at phase 0 every other cycle (bound %0d cycles and 1 contest)",
            round, r1.cycle, r1.cycle - legal, legal, r1.lost, TIE_BOUND);
    end
  end

  $display("RESULT rank_tie_alternate: %0d of %0d rounds reached the case, %0d met a full tie, %0d went without a contest, %0d won a full tie, %0d late",
           reached, TIE_ROUNDS, tied, alone, won, late);
  if (late != 0) begin
    fail($sformatf("%0d rounds past the full-tie bound, first %s", late, first_late));
    return;
  end
  if (tied == 0) fail("no round had R1 meet the rank-0 stream in a full tie, so the stimulus missed its purpose");
endtask
