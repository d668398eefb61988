// Issue stage of the timing unit
//
// Every finalist gets a mask of the phases at which it would be legal in the
// next cycle, built from bank, bank-group and rank masks that already count
// the commands on the broadcast now. Normally the column slot takes its best
// legal finalist first and the row slot its best finalist that fits beside
// it at least 2 nCK apart. At an activation-bound set (row_first) the order
// is reversed, so the row command keeps its earliest phase. Both commands
// and every finalist's result are registered, so they appear together in
// the next cycle.
module oxl_timing_issue
  import oxl_pkg::*;
  import oxl_timing_pkg::*;
#(
    parameter  int unsigned RANKS_P           = RANKS,
    parameter  int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    parameter  int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    localparam int unsigned BANKS_PER_RANK_P  = BANK_GROUPS_P * BANKS_PER_GROUP_P
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   enable,
    input logic                                   row_first,
    input cand_t [ RANKS_P-1:0][FIN_PER_RANK-1:0] fin,
    input logic                                   bubble_req,

    // Bank, group and rank state including the current broadcast
    input logic     [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            open_now,
    input logic     [      RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            known_now,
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
    output logic                                   bubble_q,
    output logic   [RANKS_P-1:0][FIN_PER_RANK-1:0] issued_q,
    output logic   [RANKS_P-1:0][FIN_PER_RANK-1:0] rejected_q
);

  localparam int unsigned PHASES = NCK_PER_CYCLE;
  localparam int unsigned SET_BITS = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 0;
  localparam int unsigned ROW_FINALISTS = 2 * RANKS_P;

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

  // Legal phases per bank and command, from state alone. These settle while
  // the finalists are still on their way, so a finalist only selects its
  // bank's entry through a one-hot AND-OR.
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_act;
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_pre;
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_drfm;
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_rd;
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_rd_ap;
  phases_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0] bank_wr;
  phases_t [RANKS_P-1:0][BANKS_PER_GROUP_P-1:0] set_refsb;
  phases_t [RANKS_P-1:0][BANKS_PER_GROUP_P-1:0] set_rfm;
  phases_t [RANKS_P-1:0] rank_refab;

  always_comb begin
    for (int r = 0; r < RANKS_P; r++) begin
      phases_t any;
      phases_t rank_ref;
      logic    rank_closed;
      any = enable ? rank_any_mask[r][PHASES-1:0] & bus_mask : '0;
      rank_closed = ~|open_now[r];
      rank_ref = '1;
      for (int s = 0; s < BANKS_PER_GROUP_P; s++) begin
        set_refsb[r][s] = any & rank_refresh_mask[r][PHASES-1:0];
        set_rfm[r][s]   = any;
      end
      for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
        int unsigned g;
        int unsigned s;
        phases_t     cas;
        g = b >> SET_BITS;
        s = b & (BANKS_PER_GROUP_P - 1);
        bank_act[r][b] = open_now[r][b] ? '0 : any & act_mask[r][b][PHASES-1:0] &
            group_act_mask[r][g][PHASES-1:0] & rank_act_mask[r][PHASES-1:0];
        bank_pre[r][b] = open_now[r][b] ? any & pre_mask[r][b][PHASES-1:0] : '0;
        bank_drfm[r][b] = open_now[r][b] ? '0 : any & ref_mask[r][b][PHASES-1:0];
        cas = (open_now[r][b] && known_now[r][b]) ? any & cas_mask[r][b][PHASES-1:0] : '0;
        bank_rd[r][b] = cas & group_rd_mask[r][g][PHASES-1:0] & rank_rd_mask[r][PHASES-1:0];
        bank_rd_ap[r][b] = bank_rd[r][b] & aprd_mask[r][b][PHASES-1:0];
        bank_wr[r][b] = cas & group_wr_mask[r][g][PHASES-1:0] & rank_wr_mask[r][PHASES-1:0];
        rank_ref = rank_ref & ref_mask[r][b][PHASES-1:0];
        if (open_now[r][b]) begin
          set_refsb[r][s] = '0;
          set_rfm[r][s]   = '0;
        end
        set_refsb[r][s] = set_refsb[r][s] & ref_mask[r][b][PHASES-1:0];
        set_rfm[r][s]   = set_rfm[r][s] & ref_mask[r][b][PHASES-1:0];
      end
      rank_refab[r] = rank_closed ? any & rank_ref & rank_refresh_mask[r][PHASES-1:0] : '0;
    end
  end

  // One-hot bank of each finalist, zero when out of range
  function automatic logic [BANKS_PER_RANK_P-1:0] bank_onehot(input logic [BANK_W-1:0] bank);
    bank_onehot = '0;
    for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
      bank_onehot[b] = 32'(bank) == b;
    end
  endfunction

  function automatic logic [BANKS_PER_GROUP_P-1:0] set_onehot(input logic [BANK_W-1:0] bank);
    for (int s = 0; s < BANKS_PER_GROUP_P; s++) begin
      set_onehot[s] = (int'(bank) & (BANKS_PER_GROUP_P - 1)) == s && bank_in_range(bank);
    end
  endfunction

  // Row-slot legality
  phases_t [ROW_FINALISTS-1:0] row_ok;

  always_comb begin
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      logic [BANKS_PER_RANK_P-1:0] bank_sel;
      logic [BANKS_PER_GROUP_P-1:0] set_sel;
      phases_t act;
      phases_t pre;
      phases_t drfm;
      phases_t refsb;
      phases_t rfm;
      int unsigned r;
      r = row_rank(i);
      bank_sel = bank_onehot(row_cand[i].bank);
      set_sel = set_onehot(row_cand[i].bank);
      act = '0;
      pre = '0;
      drfm = '0;
      refsb = '0;
      rfm = '0;
      for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
        if (bank_sel[b]) begin
          act  = act | bank_act[r][b];
          pre  = pre | bank_pre[r][b];
          drfm = drfm | bank_drfm[r][b];
        end
      end
      for (int s = 0; s < BANKS_PER_GROUP_P; s++) begin
        if (set_sel[s]) begin
          refsb = refsb | set_refsb[r][s];
          rfm   = rfm | set_rfm[r][s];
        end
      end
      unique case (row_cand[i].cmd)
        CMD_ACT:   row_ok[i] = act;
        CMD_PRE:   row_ok[i] = pre;
        CMD_REFAB: row_ok[i] = rank_refab[r];
        CMD_REFSB: row_ok[i] = refsb;
        CMD_RFM:   row_ok[i] = rfm;
        CMD_DRFM:  row_ok[i] = drfm;
        default:   row_ok[i] = '0;
      endcase
      if (!row_cand[i].valid) row_ok[i] = '0;
    end
  end

  // Column bubble. A request is granted unless one was granted in the cycle
  // before, because the host drops its request only after it has seen the
  // bubble on the broadcast.
  logic bubble_grant;

  assign bubble_grant = bubble_req && !bubble_q;

  // Column-slot legality. The row is compared in every bank at once, which
  // is shorter than gathering the open row first.
  phases_t [RANKS_P-1:0] col_ok;

  always_comb begin
    for (int r = 0; r < RANKS_P; r++) begin
      logic [BANKS_PER_RANK_P-1:0] bank_sel;
      logic hit;
      phases_t rd;
      phases_t rd_ap;
      phases_t wr;
      bank_sel = bank_onehot(col_cand[r].bank);
      hit = 1'b0;
      rd = '0;
      rd_ap = '0;
      wr = '0;
      for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
        if (bank_sel[b]) begin
          hit   = hit | (row_now[r][b] == col_cand[r].row);
          rd    = rd | bank_rd[r][b];
          rd_ap = rd_ap | bank_rd_ap[r][b];
          wr    = wr | bank_wr[r][b];
        end
      end
      unique case (col_cand[r].cmd)
        CMD_RD:  col_ok[r] = col_cand[r].ap ? rd_ap : rd;
        CMD_WR:  col_ok[r] = wr;
        default: col_ok[r] = '0;
      endcase
      if (!col_cand[r].valid || !hit || bubble_grant) col_ok[r] = '0;
    end
  end

  // Priority order, independent of legality so it settles early. A full
  // tie between the ranks goes to the rank that lost the last one. The turn
  // is a register (set while the higher rank has it), so it adds nothing to
  // the compare.
  logic                                        tie_turn_q;
  logic [      RANKS_P-1:0][      RANKS_P-1:0] col_beats;
  logic [      RANKS_P-1:0][      RANKS_P-1:0] col_same;
  logic [ROW_FINALISTS-1:0][ROW_FINALISTS-1:0] row_beats;

  always_comb begin
    for (int c = 0; c < RANKS_P; c++) begin
      for (int d = 0; d < RANKS_P; d++) begin
        col_same[c][d]  = col_cand[c].prio == col_cand[d].prio;
        col_beats[c][d] = col_cand[c].prio > col_cand[d].prio ||
            (col_same[c][d] && ((c < d) != tie_turn_q));
      end
    end
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      for (int j = 0; j < ROW_FINALISTS; j++) begin
        row_beats[i][j] = (i < j) ? row_cand[i].prio >= row_cand[j].prio :
            row_cand[i].prio > row_cand[j].prio;
      end
    end
  end

  // Column choice for every phase the row command may take (option PHASES:
  // none), computed in parallel so that a row-first cycle only selects one.
  // Within one prio class the earlier legal phase wins and prio only breaks
  // a tie. After a RD at nCK t the other rank may go at t + 6 but the same
  // rank only at t + 8, so taking an older finalist at a later phase would
  // cost the data bus two nCK and break the rank alternation.
  localparam int unsigned COL_OPTIONS = PHASES + 1;

  function automatic phases_t clear_of(input int unsigned q0);
    for (int q = 0; q < PHASES; q++) begin
      clear_of[q] = q - int'(q0) >= int'(CMD_BUS_NCK) || int'(q0) - q >= int'(CMD_BUS_NCK);
    end
  endfunction

  phases_t [COL_OPTIONS-1:0][     RANKS_P-1:0] col_fit;
  logic    [COL_OPTIONS-1:0][     RANKS_P-1:0] col_pick;
  logic    [COL_OPTIONS-1:0]                   col_tie;
  logic    [    RANKS_P-1:0][PRIO_CLASS_W-1:0] col_class;

  always_comb begin
    for (int c = 0; c < RANKS_P; c++) begin
      col_class[c] = col_cand[c].prio[PRIO_W-1-:PRIO_CLASS_W];
    end

    for (int o = 0; o < COL_OPTIONS; o++) begin
      logic [RANKS_P-1:0][PHASE_W-1:0] first;
      for (int c = 0; c < RANKS_P; c++) begin
        col_fit[o][c] = (o < PHASES) ? col_ok[c] & clear_of(o) : col_ok[c];
        first[c] = first_phase(col_fit[o][c]);
      end
      col_tie[o] = 1'b0;
      for (int c = 0; c < RANKS_P; c++) begin
        col_pick[o][c] = |col_fit[o][c];
        for (int d = c + 1; d < RANKS_P; d++) begin
          if (|col_fit[o][c] && |col_fit[o][d] && first[c] == first[d] && col_same[c][d]) begin
            col_tie[o] = 1'b1;
          end
        end
        for (int d = 0; d < RANKS_P; d++) begin
          if (d != c && |col_fit[o][d] && !(col_class[c] > col_class[d] ||
              (col_class[c] == col_class[d] && (first[c] < first[d] ||
                                                (first[c] == first[d] && col_beats[c][d])))))
          begin
            col_pick[o][c] = 1'b0;
          end
        end
      end
    end
  end

  // Column-first choice
  logic [RANKS_P-1:0] col_sel;
  logic [  RANKS_P:0] col_option;

  assign col_sel    = col_pick[PHASES];
  assign col_option = {~|col_sel, col_sel};

  // Row choice for every column outcome (option RANKS_P: no column command),
  // computed in parallel and picked by the column choice to keep the two
  // selections off one serial path.
  logic [ROW_FINALISTS-1:0][      RANKS_P-1:0][2*PHASE_W:0] pair;
  logic [ROW_FINALISTS-1:0][      RANKS_P-1:0]              pre_cut;
  logic [        RANKS_P:0][ROW_FINALISTS-1:0]              row_fits;
  logic [        RANKS_P:0][ROW_FINALISTS-1:0]              row_pick;
  logic [ROW_FINALISTS-1:0]                                 row_sel;

  always_comb begin
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      for (int c = 0; c < RANKS_P; c++) begin
        // A PRE beside a CAS to its own bank would cut the CAS off, so the
        // two never share a cycle.
        pre_cut[i][c] = row_cand[i].cmd == CMD_PRE && row_rank(i) == c &&
            row_cand[i].bank == col_cand[c].bank;
        pair[i][c] = pre_cut[i][c] ? '0 : pair_phases(row_ok[i], col_ok[c]);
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

  // Row-first choice. The row slot takes its best legal finalist at its
  // earliest phase, and the column slot the choice made for that phase.
  // The row phase is one-hot, so the column command and its phase are one
  // AND-OR over the options.
  logic [ROW_FINALISTS-1:0]                           lead_sel;
  logic [  COL_OPTIONS-1:0]                           lead_option;
  logic [      RANKS_P-1:0]                           lead_cut;
  logic [      RANKS_P-1:0]                           follow_sel;
  logic [  COL_OPTIONS-1:0][RANKS_P-1:0][PHASE_W-1:0] option_phase;
  logic [      PHASE_W-1:0]                           follow_phase;

  function automatic phases_t first_onehot(input phases_t m);
    first_onehot = '0;
    for (int q = PHASES - 1; q >= 0; q--) begin
      if (m[q]) first_onehot = phases_t'(1) << q;
    end
  endfunction

  always_comb begin
    lead_sel = row_pick[RANKS_P];
    lead_option = '0;
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      if (lead_sel[i]) lead_option[PHASES-1:0] = lead_option[PHASES-1:0] | first_onehot(row_ok[i]);
    end
    lead_option[PHASES] = ~|lead_sel;

    for (int c = 0; c < RANKS_P; c++) begin
      lead_cut[c] = 1'b0;
      for (int i = 0; i < ROW_FINALISTS; i++) begin
        if (lead_sel[i] && pre_cut[i][c]) lead_cut[c] = 1'b1;
      end
    end

    follow_sel   = '0;
    follow_phase = '0;
    for (int o = 0; o < COL_OPTIONS; o++) begin
      for (int c = 0; c < RANKS_P; c++) begin
        option_phase[o][c] = col_pick[o][c] ? first_phase(col_fit[o][c]) : '0;
        if (lead_option[o] && !lead_cut[c]) begin
          follow_sel[c] = follow_sel[c] | col_pick[o][c];
          follow_phase  = follow_phase | option_phase[o][c];
        end
      end
    end
  end

  // Next broadcast, built by AND-OR over the one-hot choices
  logic   [      RANKS_P-1:0]                   col_take;
  issue_t [        SLOTS-1:0]                   slot_d;
  logic   [      RANKS_P-1:0][FIN_PER_RANK-1:0] issued_d;
  logic   [ROW_FINALISTS-1:0]                   row_issue;

  always_comb begin
    logic [PHASE_W-1:0] row_phase;
    logic [PHASE_W-1:0] col_phase;
    row_phase = '0;
    col_phase = '0;
    issued_d  = '0;

    row_issue = row_first ? lead_sel : row_sel;
    col_take  = row_first ? follow_sel : col_sel;

    // Column-first phases
    if (!row_first) begin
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
    end

    // Row-first phases
    if (row_first) begin
      for (int i = 0; i < ROW_FINALISTS; i++) begin
        if (lead_sel[i]) row_phase = row_phase | first_phase(row_ok[i]);
      end
      col_phase = follow_phase;
    end

    slot_d = '0;
    for (int i = 0; i < ROW_FINALISTS; i++) begin
      if (row_issue[i]) begin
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
      if (col_take[c]) begin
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

  // Turn of the full tie, passed on only by a tie that issues its column
  // command. At an activation-bound set a PRE to the winner's bank in the
  // row slot can leave the column slot empty.
  logic tie_issued;

  assign tie_issued = row_first ? |(lead_option & col_tie) && |follow_sel : col_tie[PHASES];

  // Finalist ranks come from their position, and row commands carry no column
  logic unused;
  assign unused = ^{row_cand, col_cand};

  // Results and commands leave registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q     <= '0;
      bubble_q   <= 1'b0;
      issued_q   <= '0;
      rejected_q <= '0;
      tie_turn_q <= 1'b0;
    end else begin
      slot_q   <= slot_d;
      if (tie_issued) tie_turn_q <= !tie_turn_q;
      bubble_q <= bubble_grant;
      issued_q <= issued_d;
      for (int r = 0; r < RANKS_P; r++) begin
        for (int k = 0; k < FIN_PER_RANK; k++) begin
          rejected_q[r][k] <= fin[r][k].valid && !issued_d[r][k];
        end
      end
    end
  end

endmodule
