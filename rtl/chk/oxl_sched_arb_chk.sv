// Checks for the withdrawal of WRs at the rank step
module oxl_sched_arb_chk
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
#(
    parameter int unsigned BANK_GROUPS_P = BANK_GROUPS,
    parameter int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    localparam int unsigned RANK_BANKS = BANK_GROUPS_P * BANKS_PER_GROUP_P
) (
    input logic clk,
    input logic rst_n,

    input logic [RANK_BANKS-1:0] kill,
    input logic [RANK_BANKS-1:0] pres,
    input logic                  cas_allowed,
    input logic [  WQ_DEPTH-1:0] wr_allowed,
    input logic                  hold,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [BANK_GROUPS_P-1:0][$bits(bank_cand_t)+BA_W-1:0] col_group,
    input logic  [BANK_GROUPS_P-1:0][$bits(bank_cand_t)+BA_W-1:0] col_group_q,
    input logic  [BANK_GROUPS_P-1:0][$bits(bank_cand_t)+BA_W-1:0] rd_group_q,
    input cand_t [ FIN_PER_RANK-1:0]                              fin_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [BANK_GROUPS_P-1:0]                              withdrawn_q
);

  typedef struct packed {
    bank_cand_t      cand;
    logic [BA_W-1:0] index;
  } entry_t;

  function automatic logic usable(input entry_t entry, input int unsigned group,
                                  input logic [RANK_BANKS-1:0] busy);
    return entry.cand.valid && !busy[group*BANKS_PER_GROUP_P+int'(entry.index)];
  endfunction

  // Entries that may take the column slot
  logic [RANK_BANKS-1:0] busy;
  logic [BANK_GROUPS_P-1:0] offered;
  logic [BANK_GROUPS_P-1:0] stale;
  logic [BANK_GROUPS_P-1:0] group_wr;
  logic fin_wr_stale;

  assign busy = kill | pres;

  always_comb begin
    fin_wr_stale = 1'b0;
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      entry_t col;
      entry_t rd;
      /* verilator lint_off UNUSEDSIGNAL */
      bank_cand_t next;
      /* verilator lint_on UNUSEDSIGNAL */
      col = col_group_q[g];
      rd = rd_group_q[g];
      next = col_group[g][$bits(bank_cand_t)+BA_W-1:BA_W];
      stale[g] = col.cand.cmd == CMD_WR && (withdrawn_q[g] ||
                                            !wr_allowed[col.cand.tag[WQ_IDX_W-1:0]]);
      offered[g] = stale[g] ? usable(rd, g, busy) : usable(col, g, busy);
      group_wr[g] = next.valid && next.cmd == CMD_WR;
      if (fin_next[FIN_COL].bank[BANK_W-1:BA_W] == BG_W'(g) && withdrawn_q[g]) begin
        fin_wr_stale = 1'b1;
      end
    end
    if (fin_next[FIN_COL].cmd == CMD_WR &&
        !wr_allowed[fin_next[FIN_COL].tag[WQ_IDX_W-1:0]]) begin
      fin_wr_stale = 1'b1;
    end
  end

  // A WR finalist had an eligible slot at the rank step, and no WR of a
  // group is chosen in the cycle after that group withdrew one
  a_wr_fin_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_next[FIN_COL].valid && fin_next[FIN_COL].cmd == CMD_WR |-> !fin_wr_stale)
  else $error("WR of slot %0d chosen although withdrawn", fin_next[FIN_COL].tag[WQ_IDX_W-1:0]);

  a_group_quiet_after_withdrawal :
  assert property (@(posedge clk) disable iff (!rst_n) (withdrawn_q & group_wr) == '0)
  else $error("bank group chose a WR in the cycle after a withdrawal");

  // A withdrawn WR leaves the slot to the best read of its group or to
  // another group, never empty
  a_slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_allowed && !hold && |offered |-> fin_next[FIN_COL].valid)
  else $error("column slot left empty with a candidate offered (groups %b)", offered);

  c_withdrawn_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      |stale && fin_next[FIN_COL].valid && fin_next[FIN_COL].cmd == CMD_RD);

endmodule

bind oxl_sched_arb oxl_sched_arb_chk #(
    .BANK_GROUPS_P    (BANK_GROUPS_P),
    .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P)
) u_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .kill       (kill),
    .pres       (pres),
    .cas_allowed(cas_allowed),
    .wr_allowed (wr_allowed),
    .hold       (hold),
    .col_group  (col_group),
    .col_group_q(col_group_q),
    .rd_group_q (rd_group_q),
    .fin_next   (fin_next),
    .withdrawn_q(withdrawn_q)
);
