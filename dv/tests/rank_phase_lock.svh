// Phase lock of a rank-1 RD against a rank-0 stream in one bank group (offer period equal to tCCD_L)

// Rank 0 streams row-hit reads over the four banks of bank group 0, so its RDs go every tCCD_L,
// three cycles apart. Rank-1 bank b takes two reads of one row, so its first RD has no
// auto-precharge and its bank offers it every third cycle. When such an offer falls in the cycle
// after a rank-0 RD at phase 2 or 3, the rank turnaround has no legal phase for it in that cycle,
// and the next offer meets the next rank-0 RD in the same way. Each trial places b's reads a
// swept number of cycles after a rank-0 RD, and the wait of b's first RD is read from the PHY.
// The mixed run loads both ranks with single reads of random rows instead (RDs with
// auto-precharge), so that b's offers can meet cycles in which it loses on phase or has no legal
// phase while other rank-1 banks take rank 1's slots.
localparam int unsigned LOCK_STREAM_ROW = 'h0240;
localparam int unsigned LOCK_B_ROW = 'h0380;
localparam int unsigned LOCK_MIXED_ROW = 'h1000;
localparam int unsigned LOCK_IN_FLIGHT = 32;
localparam int unsigned LOCK_OFFSETS = 6;
localparam int unsigned LOCK_ROUNDS = 3;
localparam int unsigned LOCK_ALIGN_RUN = 3;
localparam int unsigned LOCK_ALIGN_LIMIT = 1_000;
localparam int unsigned LOCK_WARMUP = 300;
localparam int unsigned LOCK_TRIAL_LIMIT = 4_000;
localparam int unsigned LOCK_ROW_HIT = 255;

// A trial reached the case when this many rank-0 RDs at phase 2 or 3 passed b's RD after it met
// tRCD, a run of offer periods that the command path cannot explain
localparam int unsigned LOCK_REACHED = 20;

// B at the reset values with no read ahead is 258 + (N + 4) x 7 = 510 counted cycles. We count
// the slots lost to rank 0 as B counts those lost to other banks of the read's own rank, one per
// bank of the other rank and command, which gives 258 + (2N + 4) x 7 = 734. The wait is counted
// in every cycle from b's AR handshake up to the first refresh due after it, because the
// top-level checks of B leave out the cycles in which maintenance is requested.
localparam int unsigned LOCK_BOUND = 258 + (2 * BANKS_PER_RANK + 4) * 7;

// The seed picks b's bank and rows, in a bank group other than the stream's
int unsigned     lock_bank;
bit              lock_watch = 0;
bit              lock_feed = 0;
bit              lock_mixed = 0;
longint unsigned lock_rd0 [$];
longint unsigned lock_refab0 [$];
logic [AXI_ADDR_W-1:0] lock_b_addr;
int unsigned     lock_b_row;
longint          lock_b_ar;
longint          lock_b_act;
longint          lock_b_rd;

always @(posedge clk) begin
  if (rst_n && lock_watch) begin
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD && phy_cmd1_rank == 0)
      lock_rd0.push_back(cycle * NCK_PER_CYCLE + phy_cmd1_phase);
    if (phy_cmd0_valid && phy_cmd0_cmd == CMD_REFAB && phy_cmd0_rank == 0)
      lock_refab0.push_back(cycle);
    if (s_axi_arvalid && s_axi_arready && s_axi_araddr == lock_b_addr && lock_b_ar < 0)
      lock_b_ar = longint'(cycle);
    if (phy_cmd0_valid && phy_cmd0_cmd == CMD_ACT && phy_cmd0_rank == 1 &&
        phy_cmd0_bank == lock_bank && phy_cmd0_row == lock_b_row && lock_b_act < 0)
      lock_b_act = longint'(cycle * NCK_PER_CYCLE + phy_cmd0_phase);
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD && phy_cmd1_rank == 1 &&
        phy_cmd1_bank == lock_bank && phy_cmd1_col == 0 && lock_b_act >= 0 && lock_b_rd < 0)
      lock_b_rd = longint'(cycle * NCK_PER_CYCLE + phy_cmd1_phase);
  end
end

// Stream feed, staggered so that the four banks change rows at different times. The mixed
// feed keeps its reads out of b's bank.
task automatic lock_stream_feed();
  int unsigned index = 0;
  while (lock_feed) begin
    if (model.outstanding_reads() < LOCK_IN_FLIGHT && u_axi.ar_backlog() == 0) begin
      int unsigned bank = index % BANKS_PER_GROUP;
      int unsigned position = index / BANKS_PER_GROUP + 32 * bank;
      line_t line = make_line(0, bank, LOCK_STREAM_ROW + position / 128, position % 128);
      if (lock_mixed) begin
        int unsigned rank = rand_below(RANKS);
        int unsigned random_bank = rand_below(BANKS_PER_RANK);
        if (rank == 1 && random_bank == lock_bank) random_bank = (random_bank + 1) % BANKS_PER_RANK;
        line = make_line(rank, random_bank, LOCK_MIXED_ROW + rand_below(1024), rand_below(128));
      end
      read_line(req_id(1 + index % 3, (index / 3) % 32), line);
      index++;
    end
    @(posedge clk);
  end
endtask

// The last rank-0 RDs are tCCD_L apart and the last one is at phase 2 or 3
function automatic bit lock_stream_aligned();
  int unsigned size = lock_rd0.size();
  if (size < LOCK_ALIGN_RUN + 1) return 0;
  if (lock_rd0[size-1] % NCK_PER_CYCLE < 2) return 0;
  for (int unsigned i = size - LOCK_ALIGN_RUN; i < size; i++)
    if (lock_rd0[i] - lock_rd0[i-1] != longint'(timing_active.ccd_l)) return 0;
  return 1;
endfunction

// First cycle in which the refresh due at or after the given cycle falls
function automatic longint unsigned lock_next_due(longint unsigned from);
  longint unsigned count = 1;
  longint unsigned due;
  do begin
    due = init_cycle + (count * timing_active.refi + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
    count++;
  end while (due < from);
  return due;
endfunction

task automatic test_rank_phase_lock(bit mixed);
  logic [31:0] hit_limit;
  int unsigned trial = 0;
  int unsigned late = 0;
  int unsigned locked = 0;
  int unsigned most_late = 0;
  int unsigned aligned_trials = 0;
  int unsigned phase_count [NCK_PER_CYCLE];
  int unsigned spaced = 0;
  longint unsigned worst = 0;
  string first_late = "";

  watchdog_limit = 60_000;
  lock_mixed = mixed;
  lock_bank = BANKS_PER_GROUP * (1 + seed % (BANK_GROUPS - 1)) + seed % BANKS_PER_GROUP;
  start();
  wait_rfm_quiet();

  // Every row of the stream takes its 128 hits even with the next row queued behind
  reg_read(REG_HIT_LIMIT, hit_limit);
  hit_limit[HIT_LIMIT_ROW_HIT+:8] = 8'(LOCK_ROW_HIT);
  reg_write_taken(REG_HIT_LIMIT, hit_limit, "HIT_LIMIT.ROW_HIT");

  lock_b_addr = '1;
  lock_b_row = 0;
  lock_b_act = 0;
  lock_b_rd = 0;
  lock_b_ar = 0;
  lock_rd0.delete();
  lock_refab0.delete();
  lock_watch = 1;
  lock_feed = 1;
  fork
    lock_stream_feed();
  join_none
  wait_cycles(LOCK_WARMUP);

  for (int unsigned round = 0; round < LOCK_ROUNDS; round++) begin
    // Later rounds start after a rank-0 REFab, so that a lock can last most of a tREFI
    if (round > 0) begin
      int unsigned refabs = lock_refab0.size();
      while (lock_refab0.size() == refabs) @(posedge clk);
      wait_cycles(LOCK_WARMUP);
    end

    for (int unsigned offset = 0; offset < LOCK_OFFSETS; offset++) begin
      int unsigned rd0_seen = lock_rd0.size();
      longint unsigned start_cycle;
      longint unsigned due;
      longint unsigned counted;
      longint legal;
      int unsigned passed = 0;
      int unsigned phase_late = 0;
      line_t first_line;
      bit aligned = 0;

      // Place b's reads a swept number of cycles after a rank-0 RD. The stream run waits for a
      // rank-0 RD at phase 2 or 3 that ends a run of RDs tCCD_L apart, because at phase 0 or 1
      // an offer in the next cycle is legal.
      while (lock_rd0.size() == rd0_seen) @(posedge clk);
      if (!mixed) begin
        longint unsigned align_start = cycle;
        while (!lock_stream_aligned() && cycle < align_start + LOCK_ALIGN_LIMIT) begin
          rd0_seen = lock_rd0.size();
          while (lock_rd0.size() == rd0_seen) @(posedge clk);
        end
        aligned = lock_stream_aligned();
        if (aligned) aligned_trials++;
      end
      wait_cycles(offset);
      first_line = make_line(1, lock_bank, LOCK_B_ROW + 16 * seed + trial, 0);
      lock_b_row = LOCK_B_ROW + 16 * seed + trial;
      lock_b_ar = -1;
      lock_b_act = -1;
      lock_b_rd = -1;
      lock_b_addr = line_addr(first_line);
      read_line(req_id(5, trial % 32), first_line);
      read_line(req_id(6, trial % 32), make_line(1, lock_bank, LOCK_B_ROW + 16 * seed + trial, 1));
      start_cycle = cycle;
      while (lock_b_rd < 0 && cycle < start_cycle + LOCK_TRIAL_LIMIT) @(posedge clk);
      if (lock_b_ar < 0 || lock_b_act < 0 || lock_b_rd < 0) begin
        fail($sformatf("trial %0d: no AR handshake, ACT or RD of rank 1 bank %0d within %0d cycles (AR %0d, ACT nCK %0d)",
                       trial, lock_bank, LOCK_TRIAL_LIMIT, lock_b_ar, lock_b_act));
        return;
      end

      // Rank-0 RDs from the nCK at which b's RD met tRCD up to its own RD
      legal = lock_b_act + longint'(timing_active.rcd);
      foreach (lock_rd0[i])
        if (longint'(lock_rd0[i]) >= legal && longint'(lock_rd0[i]) < lock_b_rd) begin
          passed++;
          if (lock_rd0[i] % NCK_PER_CYCLE >= 2) phase_late++;
        end
      due = lock_next_due(longint'(lock_b_ar));
      counted = ((lock_b_rd / NCK_PER_CYCLE < due) ? lock_b_rd / NCK_PER_CYCLE : due) - lock_b_ar;
      $display("RESULT %s: trial %0d, offset %0d%s: AR in cycle %0d, ACT at nCK %0d, RD legal by tRCD at nCK %0d, RD at nCK %0d (cycle %0d), wait %0d cycles (%0d before the refresh due in cycle %0d), %0d rank-0 RDs passed it, %0d of them at phase 2 or 3",
               test_name, trial, offset, mixed ? "" : (aligned ? ", stream aligned" : ", stream not aligned"), lock_b_ar, lock_b_act, legal, lock_b_rd,
               lock_b_rd / NCK_PER_CYCLE, lock_b_rd / NCK_PER_CYCLE - lock_b_ar, counted, due,
               passed, phase_late);
      if (phase_late >= LOCK_REACHED) locked++;
      if (phase_late > most_late) most_late = phase_late;
      if (counted > worst) worst = counted;
      if (counted > LOCK_BOUND) begin
        late++;
        if (first_late == "")
          first_late = $sformatf(
              "trial %0d: rank 1's RD waited %0d cycles from its AR handshake before a refresh fell due, past the bound of %0d, with %0d rank-0 RDs passing it",
              trial, counted, LOCK_BOUND, passed);
      end

      // The second read closes b's row before the next trial
      wait_cycles(100);
      trial++;
    end
  end

  lock_feed = 0;
  wait_quiet();
  lock_watch = 0;
  foreach (phase_count[p]) phase_count[p] = 0;
  foreach (lock_rd0[i]) begin
    phase_count[lock_rd0[i] % NCK_PER_CYCLE]++;
    if (i > 0 && lock_rd0[i] - lock_rd0[i-1] == longint'(timing_active.ccd_l)) spaced++;
  end
  $display("RESULT %s: %0d rank-0 RDs, at phase 0 to 3: %0d %0d %0d %0d, %0d of them tCCD_L after the one before",
           test_name, lock_rd0.size(), phase_count[0], phase_count[1], phase_count[2],
           phase_count[3], spaced);
  $display("RESULT %s: %0d trials, %0d placed after an aligned stream, %0d with %0d or more rank-0 RDs at phase 2 or 3 passing b, longest counted wait %0d cycles, bound %0d, %0d rank-0 REFab",
           test_name, trial, aligned_trials, locked, LOCK_REACHED, worst, LOCK_BOUND,
           lock_refab0.size());
  if (late != 0) begin
    fail(first_late);
    return;
  end
  if (most_late < LOCK_REACHED)
    fail($sformatf("at most %0d rank-0 RDs at phase 2 or 3 passed b's RD in any trial, so the stimulus missed its purpose",
                   most_late));
endtask
