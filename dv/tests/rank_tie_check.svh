// Contests between the two ranks' column finalists, judged from the PHY command log of rank_tie.svh

localparam int unsigned TIE_RANK0_COLS = 7;
localparam int unsigned TIE_RANK1_COLS = 3;
localparam int unsigned TIE_AGE_WAIT = 300;
localparam int unsigned TIE_RANK0_ROW = 'h0123;
localparam int unsigned TIE_RANK1_ROW = 'h0456;
localparam int unsigned TIE_LOSSES_ALLOWED = 1;
localparam int unsigned TIE_RANK0_AFTER = 4;

// A rank-0 stream long enough that a rank-1 RD kept off by phase waits far past its bound
localparam int unsigned PHASE_RANK0_COLS = 12;
localparam int unsigned PHASE_RANK_TURN = 6;

// Rank-0 RDs that may pass the rank-1 RD at tRANK 6: the one that wins its first contest and the
// two before its next even offer, and at most five from the first cycle that tRCD allows
localparam int unsigned PHASE_PASS_AFTER_CONTEST = 3;
localparam int unsigned PHASE_PASS_AFTER_LEGAL = 5;

// Every read waits in the scheduler with SCHED_ENABLE clear until it is in the top age bucket,
// with the blacklist, the sampler and refresh off, so that the two ranks' RDs are equal in class
// and priority. Rank 0 has a row-hit stream over all eight bank groups, and rank 1 three hits in
// one bank, so its first two RDs carry no auto-precharge.
task automatic tie_stream_run(int unsigned rank0_cols);
  logic [31:0] ctrl;
  int unsigned id = 0;

  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  ctrl[CTRL_BL_ENABLE] = 1'b0;
  ctrl[CTRL_SCHED_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL with scheduling stopped");

  for (int unsigned col = 0; col < rank0_cols; col++)
    for (int unsigned group = 0; group < BANK_GROUPS; group++) begin
      read_line(8'(id), make_line(0, group * BANKS_PER_GROUP, TIE_RANK0_ROW, col));
      id++;
    end
  for (int unsigned col = 0; col < TIE_RANK1_COLS; col++) begin
    read_line(8'(id), make_line(1, 0, TIE_RANK1_ROW, col));
    id++;
  end
  while (u_axi.ar_backlog() != 0) @(posedge clk);
  wait_cycles(TIE_AGE_WAIT);

  tie_log.delete();
  tie_log_enable = 1;
  ctrl[CTRL_SCHED_ENABLE] = 1'b1;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.SCHED_ENABLE");
  wait_quiet();
  tie_log_enable = 0;
endtask

// Each rank-1 RD loses at most one contest before a column command of its rank issues, and the
// first one loses its first contest to rank 0, which takes the first full tie after reset.
task automatic test_rank_tie_bound();
  tie_rd_t     rds[$];
  int unsigned rank0_after;

  watchdog_limit = 50_000;
  start();
  set_refresh(0, 0, ref_postpone);
  tie_stream_run(TIE_RANK0_COLS);

  tie_rank_rds(1, rds);
  if (rds.size() != TIE_RANK1_COLS) begin
    fail($sformatf("rank_tie_bound: %0d RDs of rank 1 on the PHY, expected %0d", rds.size(),
                   TIE_RANK1_COLS));
    return;
  end
  rank0_after = tie_rank0_rds(rds[0].cycle + 1, cycle);
  foreach (rds[i])
    $display("RESULT %s: rank-1 RD %0d (ACT in cycle %0d) in cycle %0d phase %0d, %0d contests lost, %0d of them full ties, at nCK%s",
             test_name, i, rds[i].act_cycle, rds[i].cycle, rds[i].phase, rds[i].lost, rds[i].ties,
             rds[i].lost_at);
  $display("RESULT %s: %0d rank-0 RDs after the first rank-1 RD", test_name, rank0_after);

  foreach (rds[i])
    if (rds[i].lost > TIE_LOSSES_ALLOWED) begin
      fail($sformatf(
           "rank_tie_bound: rank-1 RD %0d lost %0d contests to rank 0 (rank-0 RDs at nCK%s), at most %0d allowed",
           i, rds[i].lost, rds[i].lost_at, TIE_LOSSES_ALLOWED));
      return;
    end
  if (rds[0].lost == 0)
    fail("rank_tie_bound: the first rank-1 RD met rank 0 in no contest, so the stimulus missed its case");
  else if (rank0_after < TIE_RANK0_AFTER)
    fail($sformatf(
         "rank_tie_bound: only %0d rank-0 RD after rank 1's RD, so the stream did not meet it",
         rank0_after));
endtask

// The same stream at tRANK 6 nCK, where 4 + tRANK is above tCCD_S. The rank-1 RD is legal only
// from phase 2 of the stream's cycles, so it loses its contests on phase (design review R149).
// The bound checked is that of a limit of one lost contest per column command of the rank.
task automatic test_rank_loss_phase();
  timing_t         wide = timing_active;
  tie_rd_t         rds[$];
  longint unsigned legal;
  longint unsigned window_end;
  int unsigned     after_contest;
  int unsigned     after_legal;

  watchdog_limit = 50_000;
  start();
  set_refresh(0, 0, ref_postpone);
  wide.rank_turn = 8'(PHASE_RANK_TURN);
  commit_timing(wide);
  tie_stream_run(PHASE_RANK0_COLS);

  tie_rank_rds(1, rds);
  if (rds.size() != TIE_RANK1_COLS) begin
    fail($sformatf("%0d RDs of rank 1 on the PHY, expected %0d", rds.size(),
                   TIE_RANK1_COLS));
    return;
  end

  // First cycle in which tRCD allows the first rank-1 RD at some phase
  legal = (rds[0].act_nck + timing_active.rcd) / NCK_PER_CYCLE;
  window_end = (rds[0].cycle - 1 < legal + 11) ? rds[0].cycle - 1 : legal + 11;
  after_legal = tie_rank0_rds(legal, rds[0].cycle);
  after_contest = (rds[0].lost == 0) ? 0 : tie_rank0_rds(rds[0].first_lost, rds[0].cycle);
  foreach (rds[i])
    $display("RESULT %s: rank-1 RD %0d (ACT in cycle %0d) in cycle %0d phase %0d, %0d contests lost, %0d of them full ties, at nCK%s",
             test_name, i, rds[i].act_cycle, rds[i].cycle, rds[i].phase, rds[i].lost, rds[i].ties,
             rds[i].lost_at);
  $display("RESULT %s: tRCD allows the first rank-1 RD from cycle %0d; %0d rank-0 RDs pass it from then and %0d from its first lost contest (allowed %0d and %0d)",
           test_name, legal, after_legal, after_contest, PHASE_PASS_AFTER_LEGAL,
           PHASE_PASS_AFTER_CONTEST);

  if (!tie_stream_held(legal, window_end)) begin
    fail($sformatf("rank 0 was not at phase 0 in every other cycle from cycle %0d to %0d, so the stimulus missed its case",
                   legal, window_end));
    return;
  end
  if (rds[0].lost == 0) begin
    fail("the first rank-1 RD met rank 0 in no contest, so the stimulus missed its case");
    return;
  end
  foreach (rds[i])
    if (rds[i].lost > TIE_LOSSES_ALLOWED) begin
      fail($sformatf(
           "rank-1 RD %0d lost %0d contests to rank 0 (rank-0 RDs at nCK%s), at most %0d allowed",
           i, rds[i].lost, rds[i].lost_at, TIE_LOSSES_ALLOWED));
      return;
    end
  if (after_contest > PHASE_PASS_AFTER_CONTEST || after_legal > PHASE_PASS_AFTER_LEGAL)
    fail($sformatf("%0d rank-0 RDs passed the first rank-1 RD from its first lost contest and %0d from cycle %0d, at most %0d and %0d allowed",
                   after_contest, after_legal, legal, PHASE_PASS_AFTER_CONTEST,
                   PHASE_PASS_AFTER_LEGAL));
endtask
