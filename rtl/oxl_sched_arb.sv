// Finalist arbitration of one rank
//
// Bank candidates are reduced in two registered steps: the best row and
// column candidate of each bank group, then across the groups the row best,
// a row runner-up from another group and the column best. Every compare is
// a full pairwise matrix, so each step is one comparator deep. Equal
// priorities go to the bank whose last command issued earliest, which we
// keep as an order matrix over the rank's banks, so a bank that issues
// cannot win a tie against a waiting bank again before that bank issues. A
// pending maintenance command takes the row-best place and pushes the row
// best into the runner-up place. A bank is masked while a column finalist
// without auto-precharge is out. Other finalists are not masked, so a
// rejected command is offered again in the next cycle and issues in its
// first legal cycle.
module oxl_sched_arb
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
#(
    parameter int unsigned BANK_GROUPS_P = BANK_GROUPS,
    parameter int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    parameter int unsigned RANK_INDEX = 0,
    localparam int unsigned RANK_BANKS = BANK_GROUPS_P * BANKS_PER_GROUP_P
) (
    input logic clk,
    input logic rst_n,

    input bank_cand_t [RANK_BANKS-1:0] cand,
    input logic       [RANK_BANKS-1:0] kill,
    input logic       [RANK_BANKS-1:0] issued,
    input logic       [RANK_BANKS-1:0] act_allowed,
    input logic                        cas_allowed,
    input logic                        maint_valid,
    input cand_t                       maint,
    input logic                        hold,

    output cand_t [FIN_PER_RANK-1:0] fin,
    output logic  [  RANK_BANKS-1:0] pres
);

  typedef struct packed {
    bank_cand_t      cand;
    logic [BA_W-1:0] index;
  } group_best_t;

  // Issue order
  // One bit per pair of banks i < j, set while bank i's last command issued
  // before bank j's. Banks that issue in one cycle keep their order, and
  // reset starts from bank order.
  localparam int unsigned PAIRS = RANK_BANKS * (RANK_BANKS - 1) / 2;

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * (2 * RANK_BANKS - i - 1) / 2 + j - i - 1;
  endfunction

  logic [PAIRS-1:0] first;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RANK_BANKS; i++) begin
      for (int j = i + 1; j < RANK_BANKS; j++) begin
        if (!rst_n) first[pair_index(i, j)] <= 1'b1;
        else if (issued[i] != issued[j]) first[pair_index(i, j)] <= issued[j];
      end
    end
  end

  // Constant bank numbers only; the rank step selects among these by index
  function automatic logic earlier(input int unsigned i, input int unsigned j);
    if (i == j) return 1'b0;
    if (i < j) return first[pair_index(i, j)];
    return !first[pair_index(j, i)];
  endfunction

  function automatic logic earlier_in(input int unsigned group_a, input logic [BA_W-1:0] index_a,
                                      input int unsigned group_b, input logic [BA_W-1:0] index_b);
    logic result;
    result = 1'b0;
    for (int a = 0; a < BANKS_PER_GROUP_P; a++) begin
      for (int b = 0; b < BANKS_PER_GROUP_P; b++) begin
        if (index_a == BA_W'(a) && index_b == BA_W'(b)) begin
          result = earlier(group_a * BANKS_PER_GROUP_P + a, group_b * BANKS_PER_GROUP_P + b);
        end
      end
    end
    return result;
  endfunction

  function automatic logic beats(input logic [PRIO_W-1:0] prio_a, input logic [PRIO_W-1:0] prio_b,
                                 input logic a_first);
    return prio_a > prio_b || (prio_a == prio_b && a_first);
  endfunction

  // Group step
  group_best_t [BANK_GROUPS_P-1:0] row_group;
  group_best_t [BANK_GROUPS_P-1:0] col_group;
  group_best_t [BANK_GROUPS_P-1:0] row_group_q;
  group_best_t [BANK_GROUPS_P-1:0] col_group_q;

  always_comb begin
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      logic [BANKS_PER_GROUP_P-1:0] row_valid;
      logic [BANKS_PER_GROUP_P-1:0] col_valid;
      logic [BANKS_PER_GROUP_P-1:0] row_best;
      logic [BANKS_PER_GROUP_P-1:0] col_best;
      logic [BANKS_PER_GROUP_P-1:0][PRIO_W-1:0] prio;

      for (int i = 0; i < BANKS_PER_GROUP_P; i++) begin
        int unsigned b;
        b = g * BANKS_PER_GROUP_P + i;
        prio[i] = cand[b].prio;
        row_valid[i] = cand[b].valid && is_row_cmd(cand[b].cmd) && !kill[b] && !pres[b];
        col_valid[i] = cand[b].valid && is_cas_cmd(cand[b].cmd) && !kill[b] && !pres[b];
      end

      for (int i = 0; i < BANKS_PER_GROUP_P; i++) begin
        row_best[i] = row_valid[i];
        col_best[i] = col_valid[i];
        for (int j = 0; j < BANKS_PER_GROUP_P; j++) begin
          if (j != i) begin
            logic j_wins;
            j_wins = beats(prio[j], prio[i], earlier(g * BANKS_PER_GROUP_P + j,
                                                     g * BANKS_PER_GROUP_P + i));
            row_best[i] &= !(row_valid[j] && j_wins);
            col_best[i] &= !(col_valid[j] && j_wins);
          end
        end
      end

      row_group[g] = '0;
      col_group[g] = '0;
      for (int i = 0; i < BANKS_PER_GROUP_P; i++) begin
        if (row_best[i]) begin
          row_group[g].cand  = cand[g*BANKS_PER_GROUP_P+i];
          row_group[g].index = BA_W'(i);
        end
        if (col_best[i]) begin
          col_group[g].cand  = cand[g*BANKS_PER_GROUP_P+i];
          col_group[g].index = BA_W'(i);
        end
      end
      row_group[g].cand.valid = |row_best;
      col_group[g].cand.valid = |col_best;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_group_q <= '0;
      col_group_q <= '0;
    end else begin
      row_group_q <= row_group;
      col_group_q <= col_group;
    end
  end

  // Rank step
  function automatic cand_t to_fin(input group_best_t entry, input logic [BG_W-1:0] group);
    cand_t f;
    f.valid = entry.cand.valid;
    f.prio = entry.cand.prio;
    f.cmd = entry.cand.cmd;
    f.rank = RANK_W'(RANK_INDEX);
    f.bank = {group, entry.index};
    f.row = entry.cand.row;
    f.col = entry.cand.col;
    f.ap = entry.cand.ap;
    f.tag = entry.cand.tag;
    return f;
  endfunction

  logic [BANK_GROUPS_P-1:0] row_valid;
  logic [BANK_GROUPS_P-1:0] col_valid;
  logic [BANK_GROUPS_P-1:0] row_best;
  logic [BANK_GROUPS_P-1:0] row_second;
  logic [BANK_GROUPS_P-1:0] col_best;
  logic [BANK_GROUPS_P-1:0][BANK_GROUPS_P-1:0] row_wins;
  logic [BANK_GROUPS_P-1:0][BANK_GROUPS_P-1:0] col_wins;
  cand_t row_best_fin;
  cand_t row_second_fin;
  cand_t col_best_fin;
  cand_t [FIN_PER_RANK-1:0] fin_next;
  logic [RANK_BANKS-1:0] pres_next;

  // Pairwise compares
  // One block per pair keeps each within the elaborator's loop-unroll limit
  for (genvar g = 0; g < BANK_GROUPS_P; g++) begin : g_pair_to
    for (genvar h = 0; h < BANK_GROUPS_P; h++) begin : g_pair_from
      always_comb begin
        row_wins[h][g] = h != g && beats(row_group_q[h].cand.prio, row_group_q[g].cand.prio,
            earlier_in(h, row_group_q[h].index, g, row_group_q[g].index));
        col_wins[h][g] = h != g && beats(col_group_q[h].cand.prio, col_group_q[g].cand.prio,
            earlier_in(h, col_group_q[h].index, g, col_group_q[g].index));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      logic row_busy;
      logic col_busy;
      logic row_act_allowed;
      row_busy = 1'b0;
      col_busy = 1'b0;
      row_act_allowed = 1'b0;
      for (int i = 0; i < BANKS_PER_GROUP_P; i++) begin
        if (row_group_q[g].index == BA_W'(i)) begin
          row_busy = kill[g*BANKS_PER_GROUP_P+i] || pres[g*BANKS_PER_GROUP_P+i];
          row_act_allowed = act_allowed[g*BANKS_PER_GROUP_P+i];
        end
        if (col_group_q[g].index == BA_W'(i)) begin
          col_busy = kill[g*BANKS_PER_GROUP_P+i] || pres[g*BANKS_PER_GROUP_P+i];
        end
      end
      row_valid[g] = row_group_q[g].cand.valid && !row_busy &&
          (row_group_q[g].cand.cmd != CMD_ACT || row_act_allowed);
      col_valid[g] = col_group_q[g].cand.valid && !col_busy && cas_allowed;
    end

    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      row_best[g] = row_valid[g];
      col_best[g] = col_valid[g];
      for (int h = 0; h < BANK_GROUPS_P; h++) begin
        row_best[g] &= !(row_valid[h] && row_wins[h][g]);
        col_best[g] &= !(col_valid[h] && col_wins[h][g]);
      end
    end

    // Runner-up: beaten by the best alone
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      row_second[g] = row_valid[g] && !row_best[g];
      for (int h = 0; h < BANK_GROUPS_P; h++) begin
        row_second[g] &= !(row_valid[h] && !row_best[h] && row_wins[h][g]);
      end
    end

    row_best_fin   = '0;
    row_second_fin = '0;
    col_best_fin   = '0;
    for (int g = 0; g < BANK_GROUPS_P; g++) begin
      if (row_best[g]) row_best_fin = to_fin(row_group_q[g], BG_W'(g));
      if (row_second[g]) row_second_fin = to_fin(row_group_q[g], BG_W'(g));
      if (col_best[g]) col_best_fin = to_fin(col_group_q[g], BG_W'(g));
    end
    row_best_fin.valid   = |row_best;
    row_second_fin.valid = |row_second;
    col_best_fin.valid   = |col_best;

    if (maint_valid) begin
      fin_next[FIN_ROW] = maint;
      fin_next[FIN_ALT] = row_best_fin;
    end else begin
      fin_next[FIN_ROW] = row_best_fin;
      fin_next[FIN_ALT] = row_second_fin;
    end
    fin_next[FIN_COL] = col_best_fin;

    if (hold) begin
      for (int f = 0; f < FIN_PER_RANK; f++) fin_next[f].valid = 1'b0;
    end

    // A second copy of an ACT, a PRE or a column command with auto-precharge
    // is safe: if the first issues, timing sees the bank's new state on the
    // broadcast and rejects the copy. A column command without it is never
    // offered twice, because the row hit stays legal.
    pres_next = '0;
    for (int f = 0; f < FIN_PER_RANK; f++) begin
      for (int b = 0; b < RANK_BANKS; b++) begin
        if (fin_next[f].valid && is_cas_cmd(
                fin_next[f].cmd
            ) && !fin_next[f].ap && fin_next[f].bank ==
                {BG_W'(b / BANKS_PER_GROUP_P), BA_W'(b % BANKS_PER_GROUP_P)}) begin
          pres_next[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin  <= '0;
      pres <= '0;
    end else begin
      fin  <= fin_next;
      pres <= pres_next;
    end
  end

endmodule
