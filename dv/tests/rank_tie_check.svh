// Full ties between the two ranks' column finalists, after the scheduling example of a rank-1
// RD that is offered only in cycles in which a rank-0 RD is legal at phase 0

localparam int unsigned TIE_RANK0_COLS = 7;
localparam int unsigned TIE_RANK1_COLS = 3;
localparam int unsigned TIE_AGE_WAIT = 300;
localparam int unsigned TIE_RANK0_ROW = 'h0123;
localparam int unsigned TIE_RANK1_ROW = 'h0456;
localparam int unsigned TIE_LOSSES_ALLOWED = 1;
localparam int unsigned TIE_RANK0_AFTER = 4;

typedef struct {
  longint t;
  bit     act;
  int     rank;
  int     bank;
} tie_cmd_t;

bit       tie_watch = 0;
tie_cmd_t tie_cmds[$];

always @(posedge clk) begin
  if (rst_n && tie_watch) begin
    if (phy_cmd0_valid && phy_cmd0_cmd == CMD_ACT)
      tie_cmds.push_back('{longint'(cycle) * NCK_PER_CYCLE + longint'(phy_cmd0_phase), 1,
                           int'(phy_cmd0_rank), int'(phy_cmd0_bank)});
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD)
      tie_cmds.push_back('{longint'(cycle) * NCK_PER_CYCLE + longint'(phy_cmd1_phase), 0,
                           int'(phy_cmd1_rank), int'(phy_cmd1_bank)});
  end
end

// Every read waits in the scheduler with SCHED_ENABLE clear until it is in the top age bucket,
// with the blacklist, the sampler and refresh off, so that the two ranks' RDs are equal in class
// and priority. Rank 0 has a row-hit stream over all eight bank groups, and rank 1 three hits in
// one bank, so its first RD carries no auto-precharge. A rank-0 RD at an nCK at which rank 1's
// first RD was also legal (tRCD after its ACT and tRANK after the end of the previous rank-0
// burst) is a full tie that rank 1 lost. Alternation lets it lose at most the first. The example
// needs 4 + tRANK to be no more than tCCD_S, which the default set meets (6 against 8 nCK).
task automatic test_rank_tie_bound();
  logic   [31:0] ctrl;
  longint        act1 = -1;
  longint        rd1 = -1;
  longint        legal1;
  longint        prev_rd0 = -1;
  int unsigned   losses = 0;
  int unsigned   rank0_before = 0;
  int unsigned   rank0_after = 0;
  string         lost_at = "";
  int unsigned   id = 0;

  watchdog_limit = 50_000;
  start();
  set_refresh(0, 0, ref_postpone);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  ctrl[CTRL_BL_ENABLE] = 1'b0;
  ctrl[CTRL_SCHED_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL with scheduling stopped");

  for (int unsigned col = 0; col < TIE_RANK0_COLS; col++)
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

  tie_cmds.delete();
  tie_watch = 1;
  ctrl[CTRL_SCHED_ENABLE] = 1'b1;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.SCHED_ENABLE");
  wait_quiet();
  tie_watch = 0;

  foreach (tie_cmds[i]) begin
    tie_cmd_t c = tie_cmds[i];
    if (c.act && c.rank == 1 && act1 < 0) act1 = c.t;
    if (!c.act && c.rank == 1 && rd1 < 0) rd1 = c.t;
  end
  if (act1 < 0 || rd1 < 0) begin
    fail($sformatf("rank_tie_bound: no ACT or RD of rank 1 (ACT at %0d, RD at %0d)", act1, rd1));
    return;
  end
  legal1 = act1 + longint'(timing_active.rcd);

  foreach (tie_cmds[i]) begin
    tie_cmd_t c = tie_cmds[i];
    if (c.act || c.rank != 0) continue;
    if (c.t < rd1) begin
      rank0_before++;
      if (c.t >= legal1 &&
          (prev_rd0 < 0 || c.t >= prev_rd0 + longint'(BURST_NCK) + longint'(timing_active.rank_turn))) begin
        losses++;
        lost_at = {lost_at, $sformatf(" %0d", c.t)};
      end
    end else begin
      rank0_after++;
    end
    prev_rd0 = c.t;
  end

  $display(
      "RESULT %s: rank-1 ACT at nCK %0d, RD legal from %0d, issued at %0d; %0d rank-0 RD before it, %0d of them full ties, %0d after",
      test_name, act1, legal1, rd1, rank0_before, losses, rank0_after);
  if (losses > TIE_LOSSES_ALLOWED)
    fail($sformatf(
         "rank_tie_bound: rank 1's RD lost %0d full ties to rank 0 (rank-0 RDs at nCK%s), at most %0d allowed",
         losses, lost_at, TIE_LOSSES_ALLOWED));
  else if (rank0_after < TIE_RANK0_AFTER)
    fail($sformatf(
         "rank_tie_bound: only %0d rank-0 RD after rank 1's RD, so the stream did not meet it",
         rank0_after));
endtask
