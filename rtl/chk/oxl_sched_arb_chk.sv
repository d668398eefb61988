// Checks for the rank step of the arbitration tree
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
    input logic                  hold,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [BANK_GROUPS_P-1:0][$bits(bank_cand_t)+BA_W-1:0] col_group_q,
    input cand_t [ FIN_PER_RANK-1:0]                              fin_next
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    bank_cand_t      cand;
    logic [BA_W-1:0] index;
  } entry_t;

  // Groups whose column entry may take the slot
  logic [RANK_BANKS-1:0] busy;
  logic [BANK_GROUPS_P-1:0] offered;
  logic [BANK_GROUPS_P-1:0] offered_wr;
  logic fin_from_offered;

  assign busy = kill | pres;

  always_comb begin
    fin_from_offered = 1'b0;
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      entry_t col;
      col = col_group_q[g];
      offered[g] = col.cand.valid && !busy[g*BANKS_PER_GROUP_P+int'(col.index)];
      offered_wr[g] = offered[g] && col.cand.cmd == CMD_WR;
      if (offered[g] && fin_next[FIN_COL].bank == {BG_W'(g), col.index} &&
          fin_next[FIN_COL].tag == col.cand.tag) begin
        fin_from_offered = 1'b1;
      end
    end
  end

  // The column slot is never left empty while a group offers an entry, and
  // the finalist is one of the entries offered
  a_slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_allowed && !hold && |offered |-> fin_next[FIN_COL].valid)
  else $error("column slot left empty with a candidate offered (groups %b)", offered);

  a_col_fin_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_next[FIN_COL].valid |-> fin_from_offered)
  else $error("column finalist of bank %0d is no group's entry", fin_next[FIN_COL].bank);

  // A RD that beats a WR of another group at the rank step
  c_read_over_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      |offered_wr && fin_next[FIN_COL].valid && fin_next[FIN_COL].cmd == CMD_RD);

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
    .hold       (hold),
    .col_group_q(col_group_q),
    .fin_next   (fin_next)
);
