// ACT slot accounting of the issue stage, printed with +ACT_LOSS
//
// A rank is counted as ACT-eligible in a cycle when its tFAW window, its
// tRRD masks and its refresh state allow an ACT at some phase of the cycle
// being decided. Every such cycle without an ACT of the rank is charged to
// the first reason that applies, and an ACT placed after its earliest legal
// phase is charged the nCK it gave away. Only cycles with reads waiting at
// the AXI port are counted, so idle stretches of a test stay out, and the
// counts are printed once the port has been idle for a while after a long
// window, because a failing test stops before the final block.
typedef enum int {
  LOSS_ISSUED,
  LOSS_BUS,
  LOSS_NO_FINALIST,
  LOSS_OTHER_ROW_FINALIST,
  LOSS_BANK,
  LOSS_BANK_OTHER_READY,
  LOSS_PAIR_SAME_RANK_CAS,
  LOSS_PAIR_OTHER_RANK_CAS,
  LOSS_ROW_TO_OTHER_RANK_ACT,
  LOSS_ROW_TO_OTHER_CMD,
  LOSS_REASONS
} act_loss_e;

longint unsigned act_loss_count     [RANKS][LOSS_REASONS];
longint unsigned act_loss_drift_nck [RANKS];
longint unsigned act_loss_drift_acts[RANKS];
longint unsigned act_loss_cycles;
int unsigned     act_loss_idle;
bit              act_loss_shown;

task automatic act_loss_show();
  if (act_loss_shown || !$test$plusargs("ACT_LOSS")) return;
  act_loss_shown = 1;
  for (int r = 0; r < RANKS; r++) begin
    $display("ACT_LOSS rank %0d over %0d cycles: eligible and issued %0d, bus %0d, no ACT finalist %0d, other row finalist %0d, bank not ready %0d (another bank with a ready ACT %0d), no phase beside the CAS of the same rank %0d, of the other rank %0d, row slot to the other rank's ACT %0d, to another command %0d, late phase %0d ACTs %0d nCK",
             r, act_loss_cycles, act_loss_count[r][LOSS_ISSUED], act_loss_count[r][LOSS_BUS],
             act_loss_count[r][LOSS_NO_FINALIST], act_loss_count[r][LOSS_OTHER_ROW_FINALIST],
             act_loss_count[r][LOSS_BANK] + act_loss_count[r][LOSS_BANK_OTHER_READY],
             act_loss_count[r][LOSS_BANK_OTHER_READY],
             act_loss_count[r][LOSS_PAIR_SAME_RANK_CAS],
             act_loss_count[r][LOSS_PAIR_OTHER_RANK_CAS],
             act_loss_count[r][LOSS_ROW_TO_OTHER_RANK_ACT],
             act_loss_count[r][LOSS_ROW_TO_OTHER_CMD], act_loss_drift_acts[r],
             act_loss_drift_nck[r]);
  end
endtask

always @(posedge clk) begin
  if (rst_n && u_axi.ar_backlog() == 0) begin
    act_loss_idle++;
    if (act_loss_idle == 500 && act_loss_cycles > 10_000) act_loss_show();
  end else begin
    act_loss_idle = 0;
  end
end

always @(posedge clk) begin
  if (rst_n && u_axi.ar_backlog() != 0 && u_dut.u_timing.issue_enable) begin
    act_loss_cycles++;
    for (int r = 0; r < RANKS; r++) begin
      logic [NCK_PER_CYCLE-1:0] rank_ok;
      logic [NCK_PER_CYCLE-1:0] group_ok;
      logic                     fin_act;
      logic                     fin_other;
      logic                     act_legal;
      logic                     act_fits;
      logic                     issued;
      int unsigned              first;
      act_loss_e                reason;

      group_ok = '0;
      for (int g = 0; g < BANK_GROUPS; g++) begin
        group_ok |= u_dut.u_timing.group_act_mask[r][g][NCK_PER_CYCLE-1:0];
      end
      rank_ok = u_dut.u_timing.rank_act_mask[r][NCK_PER_CYCLE-1:0] & group_ok;
      if (rank_ok != '0) begin
        fin_act   = 1'b0;
        fin_other = 1'b0;
        act_legal = 1'b0;
        act_fits  = 1'b0;
        for (int k = 0; k < 2; k++) begin
          int unsigned i;
          i = 2 * r + k;
          if (u_dut.u_timing.u_issue.row_cand[i].valid) begin
            if (u_dut.u_timing.u_issue.row_cand[i].cmd == CMD_ACT) begin
              fin_act = 1'b1;
              if (u_dut.u_timing.u_issue.row_ok[i] != '0) act_legal = 1'b1;
              for (int o = 0; o <= RANKS; o++) begin
                if (u_dut.u_timing.u_issue.col_option[o] &&
                    u_dut.u_timing.u_issue.row_fits[o][i]) begin
                  act_fits = 1'b1;
                end
              end
            end else begin
              fin_other = 1'b1;
            end
          end
        end

        issued = u_dut.u_timing.u_issue.slot_d[0].valid &&
            u_dut.u_timing.u_issue.slot_d[0].cmd == CMD_ACT &&
            int'(u_dut.u_timing.u_issue.slot_d[0].rank) == r;

        if (issued) reason = LOSS_ISSUED;
        else if ((rank_ok & u_dut.u_timing.bus_mask[NCK_PER_CYCLE-1:0]) == '0) reason = LOSS_BUS;
        else if (!fin_act) reason = fin_other ? LOSS_OTHER_ROW_FINALIST : LOSS_NO_FINALIST;
        else if (!act_legal) begin
          reason = LOSS_BANK;
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            if (u_dut.u_sched.bank_cand[r*BANKS_PER_RANK+b].valid &&
                u_dut.u_sched.bank_cand[r*BANKS_PER_RANK+b].cmd == CMD_ACT &&
                u_dut.u_timing.u_issue.bank_act[r][b] != '0) begin
              reason = LOSS_BANK_OTHER_READY;
            end
          end
        end
        else if (!act_fits) begin
          reason = (int'(u_dut.u_timing.u_issue.slot_d[1].rank) == r) ?
              LOSS_PAIR_SAME_RANK_CAS : LOSS_PAIR_OTHER_RANK_CAS;
        end else if (u_dut.u_timing.u_issue.slot_d[0].valid &&
                     u_dut.u_timing.u_issue.slot_d[0].cmd == CMD_ACT) begin
          reason = LOSS_ROW_TO_OTHER_RANK_ACT;
        end else reason = LOSS_ROW_TO_OTHER_CMD;
        act_loss_count[r][reason]++;

        // Phases given away by an ACT placed late in its cycle
        if (issued) begin
          first = NCK_PER_CYCLE;
          for (int q = NCK_PER_CYCLE - 1; q >= 0; q--) begin
            if (rank_ok[q] && u_dut.u_timing.bus_mask[q]) first = q;
          end
          if (int'(u_dut.u_timing.u_issue.slot_d[0].phase) > first) begin
            act_loss_drift_nck[r] += longint'(int'(u_dut.u_timing.u_issue.slot_d[0].phase) - int'(first));
            act_loss_drift_acts[r]++;
          end
        end
      end
    end
  end
end

final act_loss_show();

// Timing commit trace, printed with +COMMIT_TRACE: the state at the request
// and every row command issued while it is pending
always @(posedge clk) begin
  if (rst_n && $test$plusargs("COMMIT_TRACE")) begin
    if (u_dut.u_regs.commit_req_q && !u_dut.u_regs.u_regs_chk.commit_req_q) begin
      $display("[%0d] commit request: owed %0d and %0d, postpone %0d, recovery %0b, bound %0d",
               cycle, u_dut.u_regs.regs.refresh_st.owed_r0, u_dut.u_regs.regs.refresh_st.owed_r1,
               u_dut.u_regs.cfg_q.ref_postpone, u_dut.u_regs.regs.sched_st.recovery,
               u_dut.u_regs.u_regs_chk.commit_bound);
    end
    if (u_dut.u_regs.commit_req_q && phy_cmd0_valid === 1'b1) begin
      cmd_e command;
      command = cmd_e'(phy_cmd0_cmd);
      $display("[%0d] during commit: %s rank %0d bank %0d", cycle, command.name(), phy_cmd0_rank,
               phy_cmd0_bank);
    end
  end
end
