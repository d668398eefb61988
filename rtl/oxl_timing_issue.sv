// Issue stage of the timing unit
//
// Every finalist gets a mask of the phases at which it would be legal in the
// next cycle, built from bank, bank-group and rank masks that already count
// the commands on the broadcast now. The column slot takes its best legal
// finalist, and the row slot then takes its best finalist that can share the
// cycle with it at least 2 nCK apart. Both commands and every finalist's
// result are registered, so they appear together in the next cycle.
module oxl_timing_issue
  import oxl_pkg::*;
  import oxl_timing_pkg::*;
#(
    parameter  int unsigned RANKS_P           = RANKS,
    parameter  int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    parameter  int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    localparam int unsigned BANKS_PER_RANK_P  = BANK_GROUPS_P * BANKS_PER_GROUP_P
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  enable,
    input cand_t [RANKS_P-1:0][FIN_PER_RANK-1:0] fin,

    // Bank, group and rank state including the current broadcast
    input logic     [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            open_now,
    input logic     [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0][ROW_W-1:0] row_now,
    input ph_mask_t [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            act_mask,
    input ph_mask_t [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            ref_mask,
    input ph_mask_t [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            cas_mask,
    input ph_mask_t [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            pre_mask,
    input ph_mask_t [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            aprd_mask,
    input ph_mask_t [      RANKS_P-1:0][   BANK_GROUPS_P-1:0]            group_act_mask,
    input ph_mask_t [      RANKS_P-1:0][   BANK_GROUPS_P-1:0]            group_rd_mask,
    input ph_mask_t [      RANKS_P-1:0][   BANK_GROUPS_P-1:0]            group_wr_mask,
    input ph_mask_t [      RANKS_P-1:0]                                  rank_act_mask,
    input ph_mask_t [      RANKS_P-1:0]                                  rank_rd_mask,
    input ph_mask_t [      RANKS_P-1:0]                                  rank_wr_mask,
    input ph_mask_t [      RANKS_P-1:0]                                  rank_any_mask,
    input ph_mask_t [      RANKS_P-1:0]                                  rank_refresh_mask,
    input logic     [NCK_PER_CYCLE-1:0]                                  bus_mask,

    // Next broadcast and finalist results
    output issue_t [  SLOTS-1:0]                   slot_q,
    output logic   [RANKS_P-1:0][FIN_PER_RANK-1:0] issued_q,
    output logic   [RANKS_P-1:0][FIN_PER_RANK-1:0] rejected_q
);

  localparam int unsigned PHASES = NCK_PER_CYCLE;
  localparam int unsigned IDX_W = (BANKS_PER_RANK_P > 1) ? $clog2(BANKS_PER_RANK_P) : 1;
  localparam int unsigned SET_BITS = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 0;
  localparam int unsigned GROUP_W = (BANK_GROUPS_P > 1) ? $clog2(BANK_GROUPS_P) : 1;
  localparam int unsigned SET_W = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 1;
  localparam int unsigned ROW_FINALISTS = 2 * RANKS_P;
  localparam logic [IDX_W-1:0] SET_MASK = IDX_W'(BANKS_PER_GROUP_P - 1);

  typedef logic [PHASES-1:0] phases_t;

  // Row-slot candidates are numbered rank * 2 + (0 for FIN_ROW, 1 for FIN_ALT),
  // so a lower number wins a tie in prio.
  function automatic int unsigned row_rank(input int unsigned i);
    return i >> 1;
  endfunction

  function automatic int unsigned row_fin(input int unsigned i);
    return ((i & 1) != 0) ? FIN_ALT : FIN_ROW;
  endfunction

  // Phases of a row and a column command sharing one cycle, at least
  // CMD_BUS_NCK apart, earliest column phase first. Result {ok, q0, q1}.
  function automatic logic [2*PHASE_W:0] pair_phases(input phases_t row_ok, input phases_t col_ok);
    pair_phases = '0;
    for (int q1 = PHASES - 1; q1 >= 0; q1--) begin
      for (int q0 = PHASES - 1; q0 >= 0; q0--) begin
        if (row_ok[q0] && col_ok[q1] && (q0 - q1 >= int'(CMD_BUS_NCK) ||
                                         q1 - q0 >= int'(CMD_BUS_NCK))) begin
          pair_phases = {1'b1, PHASE_W'(q0), PHASE_W'(q1)};
        end
      end
    end
  endfunction

  function automatic logic [IDX_W-1:0] bank_index(input logic [BANK_W-1:0] bank);
    return IDX_W'(bank);
  endfunction

  function automatic logic bank_in_range(input logic [BANK_W-1:0] bank);
    return 32'(bank) < BANKS_PER_RANK_P;
  endfunction

  cand_t [ROW_FINALISTS-1:0] row_cand;
  cand_t [      RANKS_P-1:0] col_cand;

  for (genvar i = 0; i < ROW_FINALISTS; i++) begin : g_row_cand
    assign row_cand[i] = fin[row_rank(i)][row_fin(i)];
  end

  for (genvar r = 0; r < RANKS_P; r++) begin : g_col_cand
    assign col_cand[r] = fin[r][FIN_COL];
  end

  // Refresh aggregates over a rank and over each bank set
  logic    [RANKS_P-1:0]                        rank_closed;
  phases_t [RANKS_P-1:0]                        rank_ref;
  logic    [RANKS_P-1:0][BANKS_PER_GROUP_P-1:0] set_closed;
  phases_t [RANKS_P-1:0][BANKS_PER_GROUP_P-1:0] set_ref;

  always_comb begin
    for (int r = 0; r < RANKS_P; r++) begin
      rank_closed[r] = ~|open_now[r];
      rank_ref[r] = '1;
      for (int s = 0; s < BANKS_PER_GROUP_P; s++) begin
        set_closed[r][s] = 1'b1;
        set_ref[r][s] = '1;
      end
      for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
        rank_ref[r] = rank_ref[r] & ref_mask[r][b][PHASES-1:0];
        set_closed[r][b&(BANKS_PER_GROUP_P-1)] = set_closed[r][b&(BANKS_PER_GROUP_P-1)] &
            ~open_now[r][b];
        set_ref[r][b&(BANKS_PER_GROUP_P-1)] = set_ref[r][b&(BANKS_PER_GROUP_P-1)] &
            ref_mask[r][b][PHASES-1:0];
      end
    end
  end

  // Row-slot legality
  phases_t [ROW_FINALISTS-1:0] row_ok;

  always_comb begin
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      logic        [  IDX_W-1:0] idx;
      logic        [GROUP_W-1:0] group;
      logic        [  SET_W-1:0] set;
      phases_t                   m;
      int unsigned               r;
      r = row_rank(i);
      idx = bank_index(row_cand[i].bank);
      group = GROUP_W'(idx >> SET_BITS);
      set = SET_W'(idx & SET_MASK);
      unique case (row_cand[i].cmd)
        CMD_ACT: begin
          m = open_now[r][idx] ? '0 : act_mask[r][idx][PHASES-1:0] &
              group_act_mask[r][group][PHASES-1:0] & rank_act_mask[r][PHASES-1:0];
        end
        CMD_PRE:   m = open_now[r][idx] ? pre_mask[r][idx][PHASES-1:0] : '0;
        CMD_REFAB: m = rank_closed[r] ? rank_ref[r] & rank_refresh_mask[r][PHASES-1:0] : '0;
        CMD_REFSB: begin
          m = set_closed[r][set] ? set_ref[r][set] & rank_refresh_mask[r][PHASES-1:0] : '0;
        end
        CMD_RFM:   m = set_closed[r][set] ? set_ref[r][set] : '0;
        CMD_DRFM:  m = open_now[r][idx] ? '0 : ref_mask[r][idx][PHASES-1:0];
        default:   m = '0;
      endcase
      if (enable && row_cand[i].valid && bank_in_range(row_cand[i].bank)) begin
        row_ok[i] = m & rank_any_mask[r][PHASES-1:0] & bus_mask;
      end else begin
        row_ok[i] = '0;
      end
    end
  end

  // Column-slot legality
  phases_t [RANKS_P-1:0] col_ok;

  always_comb begin
    for (int r = 0; r < RANKS_P; r++) begin
      logic    [  IDX_W-1:0] idx;
      logic    [GROUP_W-1:0] group;
      phases_t               m;
      logic                  hit;
      idx   = bank_index(col_cand[r].bank);
      group = GROUP_W'(idx >> SET_BITS);
      hit   = open_now[r][idx] && row_now[r][idx] == col_cand[r].row;
      unique case (col_cand[r].cmd)
        CMD_RD: begin
          m = cas_mask[r][idx][PHASES-1:0] & group_rd_mask[r][group][PHASES-1:0] &
              rank_rd_mask[r][PHASES-1:0];
          if (col_cand[r].ap) m = m & aprd_mask[r][idx][PHASES-1:0];
        end
        CMD_WR: begin
          m = cas_mask[r][idx][PHASES-1:0] & group_wr_mask[r][group][PHASES-1:0] &
              rank_wr_mask[r][PHASES-1:0];
        end
        default: m = '0;
      endcase
      if (enable && col_cand[r].valid && hit && bank_in_range(col_cand[r].bank)) begin
        col_ok[r] = m & rank_any_mask[r][PHASES-1:0] & bus_mask;
      end else begin
        col_ok[r] = '0;
      end
    end
  end

  // Priority order, independent of legality so it settles early
  logic [      RANKS_P-1:0][      RANKS_P-1:0] col_beats;
  logic [ROW_FINALISTS-1:0][ROW_FINALISTS-1:0] row_beats;

  always_comb begin
    for (int c = 0; c < RANKS_P; c++) begin
      for (int d = 0; d < RANKS_P; d++) begin
        col_beats[c][d] = (c < d) ? col_cand[c].prio >= col_cand[d].prio :
            col_cand[c].prio > col_cand[d].prio;
      end
    end
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      for (int j = 0; j < ROW_FINALISTS; j++) begin
        row_beats[i][j] = (i < j) ? row_cand[i].prio >= row_cand[j].prio :
            row_cand[i].prio > row_cand[j].prio;
      end
    end
  end

  // Column choice
  // Within one prio class the earlier legal phase wins and prio only breaks
  // a tie. After a RD at nCK t the other rank may go at t + 6 but the same
  // rank only at t + 8, so taking an older finalist at a later phase would
  // cost the data bus two nCK and break the rank alternation.
  logic [RANKS_P-1:0]                   col_sel;
  logic [  RANKS_P:0]                   col_option;
  logic [RANKS_P-1:0][     PHASE_W-1:0] col_first;
  logic [RANKS_P-1:0][PRIO_CLASS_W-1:0] col_class;
  logic [RANKS_P-1:0][     RANKS_P-1:0] col_wins;

  always_comb begin
    for (int c = 0; c < RANKS_P; c++) begin
      col_first[c] = first_phase(col_ok[c]);
      col_class[c] = col_cand[c].prio[PRIO_W-1-:PRIO_CLASS_W];
    end

    for (int c = 0; c < RANKS_P; c++) begin
      for (int d = 0; d < RANKS_P; d++) begin
        col_wins[c][d] = col_class[c] > col_class[d] ||
            (col_class[c] == col_class[d] && (col_first[c] < col_first[d] ||
                                              (col_first[c] == col_first[d] && col_beats[c][d])));
      end
    end

    for (int c = 0; c < RANKS_P; c++) begin
      col_sel[c] = |col_ok[c];
      for (int d = 0; d < RANKS_P; d++) begin
        if (d != c && |col_ok[d] && !col_wins[c][d]) col_sel[c] = 1'b0;
      end
    end
    col_option = {~|col_sel, col_sel};
  end

  // Row choice for every column outcome (option RANKS_P: no column command),
  // computed in parallel and picked by the column choice to keep the two
  // selections off one serial path.
  logic [ROW_FINALISTS-1:0][      RANKS_P-1:0][2*PHASE_W:0] pair;
  logic [        RANKS_P:0][ROW_FINALISTS-1:0]              row_fits;
  logic [        RANKS_P:0][ROW_FINALISTS-1:0]              row_pick;
  logic [ROW_FINALISTS-1:0]                                 row_sel;

  always_comb begin
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      for (int c = 0; c < RANKS_P; c++) begin
        pair[i][c] = pair_phases(row_ok[i], col_ok[c]);
        // A PRE beside a CAS to its own bank would cut the CAS off, so the
        // column command keeps the cycle.
        if (row_cand[i].cmd == CMD_PRE && row_rank(
                i
            ) == c && row_cand[i].bank == col_cand[c].bank) begin
          pair[i][c] = '0;
        end
        row_fits[c][i] = pair[i][c][2*PHASE_W];
      end
      row_fits[RANKS_P][i] = |row_ok[i];
    end

    row_sel = '0;
    for (int o = 0; o <= RANKS_P; o++) begin
      for (int i = 0; i < ROW_FINALISTS; i++) begin
        row_pick[o][i] = row_fits[o][i];
        for (int j = 0; j < ROW_FINALISTS; j++) begin
          if (j != i && row_fits[o][j] && !row_beats[i][j]) row_pick[o][i] = 1'b0;
        end
      end
      if (col_option[o]) row_sel = row_sel | row_pick[o];
    end
  end

  // Next broadcast, built by AND-OR over the one-hot choices
  issue_t [SLOTS-1:0] slot_d;
  logic [RANKS_P-1:0][FIN_PER_RANK-1:0] issued_d;

  always_comb begin
    logic [PHASE_W-1:0] row_phase;
    logic [PHASE_W-1:0] col_phase;
    row_phase = '0;
    col_phase = '0;
    issued_d  = '0;
    for (int c = 0; c < RANKS_P; c++) begin
      if (col_sel[c]) col_phase = col_phase | first_phase(col_ok[c]);
    end
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      if (row_sel[i]) begin
        if (!col_option[RANKS_P]) begin
          for (int c = 0; c < RANKS_P; c++) begin
            if (col_sel[c]) begin
              row_phase = row_phase | pair[i][c][2*PHASE_W-1:PHASE_W];
            end
          end
        end else begin
          row_phase = row_phase | first_phase(row_ok[i]);
        end
      end
    end
    if (|row_sel && !col_option[RANKS_P]) begin
      col_phase = '0;
      for (int i = 0; i < ROW_FINALISTS; i++) begin
        for (int c = 0; c < RANKS_P; c++) begin
          if (row_sel[i] && col_sel[c]) col_phase = col_phase | pair[i][c][PHASE_W-1:0];
        end
      end
    end

    slot_d = '0;
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      if (row_sel[i]) begin
        slot_d[0].valid = 1'b1;
        slot_d[0].cmd = cmd_e'(slot_d[0].cmd | row_cand[i].cmd);
        slot_d[0].rank = slot_d[0].rank | RANK_W'(row_rank(i));
        slot_d[0].bank = slot_d[0].bank | row_cand[i].bank;
        slot_d[0].row = slot_d[0].row | row_cand[i].row;
        slot_d[0].tag = slot_d[0].tag | row_cand[i].tag;
        issued_d[row_rank(i)][row_fin(i)] = 1'b1;
      end
    end
    slot_d[0].phase = row_phase;

    for (int c = 0; c < RANKS_P; c++) begin
      if (col_sel[c]) begin
        slot_d[1].valid = 1'b1;
        slot_d[1].cmd   = cmd_e'(slot_d[1].cmd | col_cand[c].cmd);
        slot_d[1].rank  = slot_d[1].rank | RANK_W'(c);
        slot_d[1].bank  = slot_d[1].bank | col_cand[c].bank;
        slot_d[1].row   = slot_d[1].row | col_cand[c].row;
        slot_d[1].col   = slot_d[1].col | col_cand[c].col;
        slot_d[1].ap    = slot_d[1].ap | col_cand[c].ap;
        slot_d[1].tag   = slot_d[1].tag | col_cand[c].tag;
        issued_d[c][FIN_COL] = 1'b1;
      end
    end
    slot_d[1].phase = col_phase;
  end

  // Finalist ranks come from their position, and row commands carry no column
  logic unused;
  assign unused = ^{row_cand, col_cand};

  // Results and commands leave registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q     <= '0;
      issued_q   <= '0;
      rejected_q <= '0;
    end else begin
      slot_q   <= slot_d;
      issued_q <= issued_d;
      for (int r = 0; r < RANKS_P; r++) begin
        for (int k = 0; k < FIN_PER_RANK; k++) begin
          rejected_q[r][k] <= fin[r][k].valid && !issued_d[r][k];
        end
      end
    end
  end

endmodule
