// Full ties between the two ranks' column finalists (design review R129)

// Rank 0 streams row-hit reads across its bank groups, one RD every tCCD_S (2 cycles) at phase 0,
// while a rank-1 read R1 whose RD has no auto-precharge (R2 hits its row behind it) waits. Every
// read is queued while CTRL.SCHED_ENABLE is clear and ages into the top bucket first, so all
// finalists have equal priority. R1's bank is masked in the cycle after each offer, so once its
// offers fall in the stream's cycles each one is a full tie. By Scheduling in the interface
// specification R1 then issues at its first or second offer. Rounds differ in the number of
// older rank-1 reads of other rows in R1's bank, each of which moves R1's ACT by tRC. In every
// other round a rank-1 bank of another group takes two reads of two rows. The second one
// issues in the middle of the stream, at phase 2 of a cycle between two of its RDs, and moves
// the stream by one cycle, so R1's offers meet the stream in both parities.
localparam int unsigned TIE_ROUNDS = 12;
localparam int unsigned TIE_STREAM_BANKS = 8;
localparam int unsigned TIE_STREAM_DEPTH = 7;
localparam int unsigned TIE_SETTLE = 150;
localparam int unsigned TIE_LEADS = 3;

// From the cycle in which tRCD of R1's ACT is met at phase 0: the first offer comes within the
// 5 cycles of the command path and the second 2 cycles after it, plus one cycle of rounding.
localparam int unsigned TIE_BOUND = 5 + 2 + 1;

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

task automatic test_rank_tie_alternate();
  logic [31:0] ctrl;
  int unsigned reached = 0;
  int unsigned tied = 0;
  int unsigned late = 0;
  string       first_late = "";

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);
  wait_rfm_quiet();

  // No requester may be listed by the stream's run of grants
  reg_write_taken(REG_BLACKLIST, (BLACKLIST_RESET & ~32'hFF) | 32'hFF, "BLACKLIST threshold");

  for (int unsigned round = 0; round < TIE_ROUNDS; round++) begin
    int unsigned lead = 1 + round % TIE_LEADS;
    int unsigned extra = 2 * ((round / TIE_LEADS) % 2);
    int unsigned group = round % BANK_GROUPS;
    int unsigned tie_bank = group * BANKS_PER_GROUP + 1;
    int unsigned row_base = 200 + 16 * round;
    int unsigned r1_col = 5;
    int unsigned stream_index = 0;
    longint unsigned act_cycle = 0;
    int unsigned act_phase = 0;
    longint unsigned rd_cycle = 0;
    int unsigned rd_phase = 0;
    longint unsigned lead_done = 0;
    longint unsigned legal;
    bit found_act = 0;
    bit found_rd = 0;
    bit stream_rd [longint unsigned];
    bit other_rd [longint unsigned];
    int parity;
    bit held;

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

    foreach (tie_log[i]) begin
      tie_entry_t e = tie_log[i];
      if (e.cmd == CMD_ACT && e.rank == 1 && e.bank == tie_bank && e.row == row_base && !found_act) begin
        found_act = 1;
        act_cycle = e.cycle;
        act_phase = e.phase;
      end
      if (e.cmd == CMD_RD && e.rank == 1 && e.bank == tie_bank && e.col == r1_col && !found_rd) begin
        found_rd = 1;
        rd_cycle = e.cycle;
        rd_phase = e.phase;
      end
      if (e.cmd == CMD_RD && e.rank == 0 && e.phase == 0) stream_rd[e.cycle] = 1;
      if (e.cmd == CMD_RD && e.rank == 1 && e.bank != tie_bank && e.cycle > lead_done)
        lead_done = e.cycle;
    end
    if (!found_act || !found_rd) begin
      fail($sformatf("round %0d: no ACT or RD of R1 in rank 1 bank %0d", round, tie_bank));
      return;
    end

    // R1 may go at phase 0 of this cycle as far as its own tRCD goes
    legal = (4 * act_cycle + act_phase + timing_active.rcd + 3) / 4;

    // The case holds while rank 0 has a phase-0 RD in every other cycle from the cycle before
    // R1 was legal and rank 1 has no other column command waiting
    parity = -1;
    for (longint unsigned x = legal - 1; x <= legal; x++)
      if (stream_rd.exists(x) && stream_rd.exists(x - 2)) parity = int'(x % 2);
    held = parity >= 0 && lead_done < legal;
    if (held) begin
      longint unsigned window_end = (rd_cycle - 1 < legal + longint'(TIE_BOUND)) ? rd_cycle - 1 :
          legal + longint'(TIE_BOUND);
      for (longint unsigned x = legal; x <= window_end; x++)
        if (int'(x % 2) == parity && !stream_rd.exists(x)) held = 0;
    end
    $display("rank_tie: round %0d, %0d and %0d reads ahead: R1 ACT %0d.%0d, legal from %0d, RD %0d.%0d, stream %s",
             round, lead, extra, act_cycle, act_phase, legal, rd_cycle, rd_phase,
             held ? $sformatf("on parity %0d", parity) : "not held");
    if (!held) continue;
    reached++;

    // R1 took a stream cycle at phase 0, so it met rank 0 in a full tie there
    if (rd_phase == 0 && int'(rd_cycle % 2) == parity && stream_rd.exists(rd_cycle - 2)) tied++;

    if (rd_cycle > legal + longint'(TIE_BOUND)) begin
      late++;
      if (first_late == "")
        first_late = $sformatf(
            "round %0d: R1's RD in cycle %0d, %0d cycles after it was legal at phase 0 in cycle %0d, with rank 0 at phase 0 every other cycle (bound %0d)",
            round, rd_cycle, rd_cycle - legal, legal, TIE_BOUND);
    end
  end

  $display("RESULT rank_tie_alternate: %0d of %0d rounds reached the case, %0d won a full tie, %0d late",
           reached, TIE_ROUNDS, tied, late);
  if (late != 0) begin
    fail($sformatf("%0d rounds past the full-tie bound, first %s", late, first_late));
    return;
  end
  if (tied == 0) fail("no round had R1 meet the rank-0 stream in a full tie, so the stimulus missed its purpose");
endtask
