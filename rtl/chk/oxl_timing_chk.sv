// Checks for the timing unit
module oxl_timing_chk
  import oxl_pkg::*;
#(
    parameter  int unsigned RANKS_P           = RANKS,
    parameter  int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    parameter  int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    parameter  int unsigned RECOVERY_NCK_P    = 4095,
    localparam int unsigned BANKS_PER_RANK_P  = BANK_GROUPS_P * BANKS_PER_GROUP_P,
    localparam int unsigned BANKS_P           = RANKS_P * BANKS_PER_RANK_P
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   phy_init_done,
    input cand_t   [RANKS_P-1:0][    FIN_PER_RANK-1:0]            fin,
    input logic    [RANKS_P-1:0][    FIN_PER_RANK-1:0]            issued,
    input logic    [RANKS_P-1:0][    FIN_PER_RANK-1:0]            rejected,
    input issue_t  [  SLOTS-1:0]                                  slot,
    input logic                                                   bubble_req,
    input logic                                                   bubble,
    input timing_t                                                tim,
    input logic    [RANKS_P-1:0][BANKS_PER_RANK_P-1:0][SLOTS-1:0] bank_hit,
    input logic    [         BANKS_P-1:0]                         pre_ok,
    input logic                                                   row_first,
    input logic    [RANKS_P-1:0][   NCK_PER_CYCLE-1:0]            col_legal
);

  localparam int unsigned TIME_W = 32;
  localparam int unsigned SET_BITS = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 0;

  typedef logic [TIME_W-1:0] nck_t;

  // Finalist results
  cand_t [RANKS_P-1:0][FIN_PER_RANK-1:0] fin_q;
  logic                                  started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_q     <= '0;
      started_q <= 1'b0;
    end else begin
      fin_q     <= fin;
      started_q <= 1'b1;
    end
  end

  for (genvar r = 0; r < RANKS_P; r++) begin : g_result
    for (genvar k = 0; k < FIN_PER_RANK; k++) begin : g_fin
      localparam int unsigned S = (k == FIN_COL) ? 1 : 0;

      a_one_result :
      assert property (@(posedge clk) disable iff (!rst_n)
          started_q |-> (fin_q[r][k].valid ? (issued[r][k] ^ rejected[r][k]) :
                                             !(issued[r][k] || rejected[r][k])))
      else $error("finalist %0d/%0d: issued %0b rejected %0b", r, k, issued[r][k], rejected[r][k]);

      a_issued_on_broadcast :
      assert property (@(posedge clk) disable iff (!rst_n)
          issued[r][k] |-> slot[S].valid && slot[S].cmd == fin_q[r][k].cmd &&
                           32'(slot[S].rank) == r && slot[S].bank == fin_q[r][k].bank &&
                           slot[S].tag == fin_q[r][k].tag);
    end
  end

  // Every broadcast command is reported issued to its own finalist
  logic no_phantom;

  always_comb begin
    int row_issued;
    int col_issued;
    row_issued = 0;
    col_issued = 0;
    no_phantom = 1'b1;
    for (int r = 0; r < RANKS_P; r++) begin
      row_issued += int'(issued[r][FIN_ROW]) + int'(issued[r][FIN_ALT]);
      col_issued += int'(issued[r][FIN_COL]);
      if (slot[0].valid && 32'(slot[0].rank) == r && !issued[r][FIN_ROW] && !issued[r][FIN_ALT]) begin
        no_phantom = 1'b0;
      end
      if (slot[1].valid && 32'(slot[1].rank) == r && !issued[r][FIN_COL]) no_phantom = 1'b0;
    end
    if (row_issued != int'(slot[0].valid) || col_issued != int'(slot[1].valid)) no_phantom = 1'b0;
  end

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> no_phantom)
  else $error("broadcast row %0b column %0b without its issued finalist (issued %b)",
              slot[0].valid, slot[1].valid, issued);

  // Column bubble: granted on request unless granted in the cycle before,
  // and its broadcast carries no column command
  logic bubble_req_q;
  logic bubble_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bubble_req_q <= 1'b0;
      bubble_q     <= 1'b0;
    end else begin
      bubble_req_q <= bubble_req;
      bubble_q     <= bubble;
    end
  end

  a_bubble_no_column :
  assert property (@(posedge clk) disable iff (!rst_n) bubble |-> !slot[1].valid);

  a_bubble_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) !(bubble && bubble_q));

  a_bubble_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> bubble == (bubble_req_q && !bubble_q));

  // Rank choice of the column slot. The legal phases are the issue stage's
  // own, and the choice among them is judged here: class, then the earlier
  // phase that the slot can use, then priority, and a full tie goes to the
  // rank that did not win the last full tie that issued.
  localparam int unsigned CLASS_W = 2;

  logic [RANKS_P-1:0][NCK_PER_CYCLE-1:0] col_legal_q;
  logic                                  row_first_q;
  logic                                  tie_turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_legal_q <= '0;
      row_first_q <= 1'b0;
    end else begin
      col_legal_q <= col_legal;
      row_first_q <= row_first;
    end
  end

  function automatic int first_of(input logic [NCK_PER_CYCLE-1:0] m);
    for (int q = 0; q < NCK_PER_CYCLE; q++) begin
      if (m[q]) return q;
    end
    return NCK_PER_CYCLE;
  endfunction

  if (RANKS_P == 2) begin : g_rank_choice
    logic [1:0][NCK_PER_CYCLE-1:0] usable;
    logic                          full_tie;
    logic                          any_usable;
    int unsigned                   winner;

    always_comb begin
      logic [CLASS_W-1:0] class0;
      logic [CLASS_W-1:0] class1;
      int                 first0;
      int                 first1;
      for (int c = 0; c < 2; c++) begin
        usable[c] = col_legal_q[c];
        if (row_first_q && slot[0].valid) begin
          for (int q = 0; q < NCK_PER_CYCLE; q++) begin
            if (q - int'(slot[0].phase) < int'(CMD_BUS_NCK) &&
                int'(slot[0].phase) - q < int'(CMD_BUS_NCK)) begin
              usable[c][q] = 1'b0;
            end
          end
        end
      end
      class0 = fin_q[0][FIN_COL].prio[PRIO_W-1-:CLASS_W];
      class1 = fin_q[1][FIN_COL].prio[PRIO_W-1-:CLASS_W];
      first0 = first_of(usable[0]);
      first1 = first_of(usable[1]);
      any_usable = |usable[0] || |usable[1];
      full_tie = |usable[0] && |usable[1] && first0 == first1 &&
          fin_q[0][FIN_COL].prio == fin_q[1][FIN_COL].prio;
      if (!(|usable[1])) winner = 0;
      else if (!(|usable[0])) winner = 1;
      else if (class0 != class1) winner = (class0 > class1) ? 0 : 1;
      else if (first0 != first1) winner = (first0 < first1) ? 0 : 1;
      else if (fin_q[0][FIN_COL].prio != fin_q[1][FIN_COL].prio)
        winner = (fin_q[0][FIN_COL].prio > fin_q[1][FIN_COL].prio) ? 0 : 1;
      else winner = int'(tie_turn_q);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) tie_turn_q <= 1'b0;
      else if (full_tie && slot[1].valid) tie_turn_q <= !tie_turn_q;
    end

    a_col_rank_choice :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && slot[1].valid |-> 32'(slot[1].rank) == winner)
    else $error("column slot to rank %0d, expected rank %0d (full tie %0b, turn %0b)",
                slot[1].rank, winner, full_tie, tie_turn_q);

    // Only a PRE beside the winner at an activation-bound set empties the slot
    a_col_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && any_usable && !row_first_q |-> slot[1].valid);
  end else begin : g_no_rank_choice
    assign tie_turn_q = 1'b0;
  end

  // Slot contents
  a_row_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot[0].valid |-> slot[0].cmd inside {CMD_ACT, CMD_PRE, CMD_REFAB, CMD_REFSB, CMD_RFM,
                                            CMD_DRFM});

  a_col_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot[1].valid |-> slot[1].cmd inside {CMD_RD, CMD_WR});

  // Nothing before phy_init_done
  logic init_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) init_seen_q <= 1'b0;
    else if (phy_init_done) init_seen_q <= 1'b1;
  end

  a_no_issue_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_seen_q |-> !slot[0].valid && !slot[1].valid);

  // Command bus: 2 nCK between any two commands, also across the cycle edge
  issue_t [SLOTS-1:0] slot_q;
  logic               bus_pair_ok;
  logic               bus_carry_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= slot;
  end

  always_comb begin
    int gap;
    gap = int'(slot[0].phase) - int'(slot[1].phase);
    bus_pair_ok = !(slot[0].valid && slot[1].valid) || gap >= int'(CMD_BUS_NCK) ||
        -gap >= int'(CMD_BUS_NCK);
    bus_carry_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < SLOTS; p++) begin
        if (slot_q[p].valid && slot[s].valid && int'(slot[s].phase) + int'(NCK_PER_CYCLE) -
            int'(slot_q[p].phase) < int'(CMD_BUS_NCK)) begin
          bus_carry_ok = 1'b0;
        end
      end
    end
  end

  a_bus_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) bus_pair_ok);
  a_bus_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) bus_carry_ok);

  // Counter sources are exclusive: no bank is touched by both slots at once
  for (genvar r = 0; r < RANKS_P; r++) begin : g_hit_rank
    for (genvar b = 0; b < BANKS_PER_RANK_P; b++) begin : g_hit_bank
      a_hit_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n) !(&bank_hit[r][b]));
    end
  end

  // Shadow bank state and command times in nCK
  nck_t                                  now_q;
  logic [BANKS_P-1:0]                    open_q;
  logic [BANKS_P-1:0]                    known_q;
  logic [BANKS_P-1:0][        ROW_W-1:0] row_q;
  nck_t [BANKS_P-1:0]                    act_time_q;
  logic [BANKS_P-1:0]                    act_seen_q;
  nck_t [BANKS_P-1:0]                    pre_time_q;
  logic [BANKS_P-1:0]                    pre_seen_q;
  nck_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_act_q;
  logic [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_act_seen_q;
  nck_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_rd_q;
  logic [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_rd_seen_q;
  nck_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_wr_q;
  logic [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_wr_seen_q;
  nck_t [RANKS_P-1:0][              3:0] faw_q;
  logic [RANKS_P-1:0][              3:0] faw_seen_q;

  // Separations from the set in force at each earlier command. A commit
  // waits only for the counters of the old set, so a pair of commands
  // across the swap is judged by the set of its first command.
  typedef logic [7:0] param_t;

  param_t [BANKS_P-1:0]                    act_rcd_q;
  param_t [BANKS_P-1:0]                    act_ras_q;
  param_t [BANKS_P-1:0]                    act_rc_q;
  param_t [BANKS_P-1:0]                    pre_rp_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_act_rrd_s_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_act_rrd_l_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_rd_ccd_s_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_rd_ccd_l_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_wr_ccd_s_q;
  param_t [RANKS_P-1:0][BANK_GROUPS_P-1:0] group_wr_ccd_l_q;
  param_t [RANKS_P-1:0][              3:0] faw_need_q;

  function automatic int flat_bank(input logic [RANK_W-1:0] rank, input logic [BANK_W-1:0] bank);
    return int'(rank) * BANKS_PER_RANK_P + int'(bank);
  endfunction

  function automatic int group_of(input logic [BANK_W-1:0] bank);
    return int'(bank) >> SET_BITS;
  endfunction

  // Only the bank fields of a command and the checked parameters are read
  logic unused;
  assign unused = ^{tim};

  function automatic logic since(input logic seen, input nck_t then, input nck_t at,
                                 input int unsigned need);
    return !seen || (at - then) >= nck_t'(need);
  endfunction

  logic state_ok;
  logic rcd_ok;
  logic rp_ok;
  logic ras_ok;
  logic rc_ok;
  logic rrd_ok;
  logic faw_ok;
  logic ccd_ok;

  always_comb begin
    nck_t row_at;
    nck_t col_at;
    int   rb;
    int   cb;
    int   need;
    need = 0;
    row_at = now_q + nck_t'(slot[0].phase);
    col_at = now_q + nck_t'(slot[1].phase);
    rb = (slot[0].valid && slot[0].cmd != CMD_REFAB && 32'(slot[0].bank) < BANKS_PER_RANK_P) ?
        flat_bank(slot[0].rank, slot[0].bank) : 0;
    cb = (slot[1].valid && 32'(slot[1].bank) < BANKS_PER_RANK_P) ?
        flat_bank(slot[1].rank, slot[1].bank) : 0;
    state_ok = 1'b1;
    rcd_ok = 1'b1;
    rp_ok = 1'b1;
    ras_ok = 1'b1;
    rc_ok = 1'b1;
    rrd_ok = 1'b1;
    faw_ok = 1'b1;
    ccd_ok = 1'b1;

    if (slot[0].valid && slot[0].cmd == CMD_ACT) begin
      if (open_q[rb]) state_ok = 1'b0;
      rp_ok = since(pre_seen_q[rb], pre_time_q[rb], row_at, int'(pre_rp_q[rb]));
      rc_ok = since(act_seen_q[rb], act_time_q[rb], row_at, int'(act_rc_q[rb]));
      for (int g = 0; g < BANK_GROUPS_P; g++) begin
        need = (g == group_of(slot[0].bank)) ? int'(group_act_rrd_l_q[slot[0].rank][g]) :
            int'(group_act_rrd_s_q[slot[0].rank][g]);
        if (!since(
                group_act_seen_q[slot[0].rank][g], group_act_q[slot[0].rank][g], row_at, need
            )) begin
          rrd_ok = 1'b0;
        end
      end
      faw_ok = since(faw_seen_q[slot[0].rank][3], faw_q[slot[0].rank][3], row_at,
                     int'(faw_need_q[slot[0].rank][3]));
    end
    if (slot[0].valid && slot[0].cmd == CMD_PRE) begin
      if (!open_q[rb]) state_ok = 1'b0;
      ras_ok = since(act_seen_q[rb], act_time_q[rb], row_at, int'(act_ras_q[rb]));
    end
    if (slot[1].valid) begin
      if (!open_q[cb] || !known_q[cb] || row_q[cb] != slot[1].row) state_ok = 1'b0;
      rcd_ok = since(act_seen_q[cb], act_time_q[cb], col_at, int'(act_rcd_q[cb]));
      need   = 0;
      for (int g = 0; g < BANK_GROUPS_P; g++) begin
        need = (g == group_of(slot[1].bank)) ? int'(group_rd_ccd_l_q[slot[1].rank][g]) :
            int'(group_rd_ccd_s_q[slot[1].rank][g]);
        if (slot[1].cmd == CMD_RD && !since(
                group_rd_seen_q[slot[1].rank][g], group_rd_q[slot[1].rank][g], col_at, need
            )) begin
          ccd_ok = 1'b0;
        end
        need = (g == group_of(slot[1].bank)) ? int'(group_wr_ccd_l_q[slot[1].rank][g]) :
            int'(group_wr_ccd_s_q[slot[1].rank][g]);
        if (slot[1].cmd == CMD_WR && !since(
                group_wr_seen_q[slot[1].rank][g], group_wr_q[slot[1].rank][g], col_at, need
            )) begin
          ccd_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q            <= '0;
      open_q           <= '1;
      known_q          <= '0;
      row_q            <= '0;
      act_time_q       <= '0;
      act_seen_q       <= '0;
      pre_time_q       <= '0;
      pre_seen_q       <= '0;
      group_act_q      <= '0;
      group_act_seen_q <= '0;
      group_rd_q       <= '0;
      group_rd_seen_q  <= '0;
      group_wr_q       <= '0;
      group_wr_seen_q  <= '0;
      faw_q            <= '0;
      faw_seen_q       <= '0;
      act_rcd_q         <= '0;
      act_ras_q         <= '0;
      act_rc_q          <= '0;
      pre_rp_q          <= '0;
      group_act_rrd_s_q <= '0;
      group_act_rrd_l_q <= '0;
      group_rd_ccd_s_q  <= '0;
      group_rd_ccd_l_q  <= '0;
      group_wr_ccd_s_q  <= '0;
      group_wr_ccd_l_q  <= '0;
      faw_need_q        <= '0;
    end else begin
      now_q <= now_q + nck_t'(NCK_PER_CYCLE);
      if (slot[0].valid && slot[0].cmd == CMD_ACT) begin
        open_q[flat_bank(slot[0].rank, slot[0].bank)] <= 1'b1;
        known_q[flat_bank(slot[0].rank, slot[0].bank)] <= 1'b1;
        row_q[flat_bank(slot[0].rank, slot[0].bank)] <= slot[0].row;
        act_time_q[flat_bank(slot[0].rank, slot[0].bank)] <= now_q + nck_t'(slot[0].phase);
        act_seen_q[flat_bank(slot[0].rank, slot[0].bank)] <= 1'b1;
        group_act_q[slot[0].rank][group_of(slot[0].bank)] <= now_q + nck_t'(slot[0].phase);
        group_act_seen_q[slot[0].rank][group_of(slot[0].bank)] <= 1'b1;
        faw_q[slot[0].rank] <= {faw_q[slot[0].rank][2:0], now_q + nck_t'(slot[0].phase)};
        faw_seen_q[slot[0].rank] <= {faw_seen_q[slot[0].rank][2:0], 1'b1};
        act_rcd_q[flat_bank(slot[0].rank, slot[0].bank)] <= tim.rcd;
        act_ras_q[flat_bank(slot[0].rank, slot[0].bank)] <= tim.ras;
        act_rc_q[flat_bank(slot[0].rank, slot[0].bank)] <= tim.rc;
        group_act_rrd_s_q[slot[0].rank][group_of(slot[0].bank)] <= tim.rrd_s;
        group_act_rrd_l_q[slot[0].rank][group_of(slot[0].bank)] <= tim.rrd_l;
        faw_need_q[slot[0].rank] <= {faw_need_q[slot[0].rank][2:0], tim.faw};
      end
      if (slot[0].valid && slot[0].cmd == CMD_PRE) begin
        open_q[flat_bank(slot[0].rank, slot[0].bank)] <= 1'b0;
        pre_time_q[flat_bank(slot[0].rank, slot[0].bank)] <= now_q + nck_t'(slot[0].phase);
        pre_seen_q[flat_bank(slot[0].rank, slot[0].bank)] <= 1'b1;
        pre_rp_q[flat_bank(slot[0].rank, slot[0].bank)] <= tim.rp;
      end
      if (slot[1].valid) begin
        if (slot[1].ap) open_q[flat_bank(slot[1].rank, slot[1].bank)] <= 1'b0;
        if (slot[1].cmd == CMD_RD) begin
          group_rd_q[slot[1].rank][group_of(slot[1].bank)] <= now_q + nck_t'(slot[1].phase);
          group_rd_seen_q[slot[1].rank][group_of(slot[1].bank)] <= 1'b1;
          group_rd_ccd_s_q[slot[1].rank][group_of(slot[1].bank)] <= tim.ccd_s;
          group_rd_ccd_l_q[slot[1].rank][group_of(slot[1].bank)] <= tim.ccd_l;
        end else begin
          group_wr_q[slot[1].rank][group_of(slot[1].bank)] <= now_q + nck_t'(slot[1].phase);
          group_wr_seen_q[slot[1].rank][group_of(slot[1].bank)] <= 1'b1;
          group_wr_ccd_s_q[slot[1].rank][group_of(slot[1].bank)] <= tim.ccd_s;
          group_wr_ccd_l_q[slot[1].rank][group_of(slot[1].bank)] <= tim.ccd_l;
        end
      end
    end
  end

  // Recovery wait. The shadow clock starts at 4 nCK in the first cycle after
  // reset, so a command at nCK now_q + phase lies now_q + phase - 4 after it.
  logic recovery_ok;

  assign recovery_ok = (!slot[0].valid || now_q + nck_t'(slot[0].phase) >=
                        nck_t'(RECOVERY_NCK_P + NCK_PER_CYCLE)) &&
      (!slot[1].valid || now_q + nck_t'(slot[1].phase) >= nck_t'(RECOVERY_NCK_P + NCK_PER_CYCLE));

  a_recovery_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) recovery_ok);

  // Banks start open with an unknown row, which takes only a PRE. The shadow
  // does not time auto-precharges, so tRP is checked after an
  // explicit PRE only. The smoke and top-level DRAM model check the rest.
  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok);
  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) rcd_ok);
  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) rp_ok);
  a_tras :
  assert property (@(posedge clk) disable iff (!rst_n) ras_ok);
  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) rc_ok);
  a_trrd :
  assert property (@(posedge clk) disable iff (!rst_n) rrd_ok);
  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) faw_ok);
  a_tccd :
  assert property (@(posedge clk) disable iff (!rst_n) ccd_ok);

  // PRE readiness is registered from the look-ahead bit of the PRE mask, which
  // allows a PRE in the last phase of the broadcast after next. The shadow
  // holds every ACT up to the previous broadcast here, so tRAS of the ACT's
  // set must be met at nCK now_q + 2 * NCK_PER_CYCLE - 1. Only tRAS is held
  // by the shadow, and tRTP and write recovery are left to the DRAM model.
  for (genvar k = 0; k < BANKS_P; k++) begin : g_pre_ok
    a_pre_ok_tras :
    assert property (@(posedge clk) disable iff (!rst_n)
        pre_ok[k] |-> since(act_seen_q[k], act_time_q[k],
                            now_q + nck_t'(2 * NCK_PER_CYCLE - 1), int'(act_ras_q[k])))
    else $error("bank %0d: pre_ok %0d nCK after its ACT, tRAS %0d", k,
                now_q + nck_t'(2 * NCK_PER_CYCLE - 1) - act_time_q[k], act_ras_q[k]);
  end

endmodule

bind oxl_timing oxl_timing_chk #(
    .RANKS_P          (RANKS_P),
    .BANK_GROUPS_P    (BANK_GROUPS_P),
    .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P),
    .RECOVERY_NCK_P   (RECOVERY_NCK_P)
) u_timing_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .phy_init_done(phy_init_done),
    .fin          (cand.fin),
    .issued       (cand.issued),
    .rejected     (cand.rejected),
    .slot         (slot_q),
    .bubble_req   (issue.bubble_req),
    .bubble       (issue.bubble),
    .tim          (t),
    .bank_hit     (bank_hit),
    .pre_ok       (bank.pre_ok),
    .row_first    (act_first_q),
    .col_legal    (u_issue.col_ok)
);
