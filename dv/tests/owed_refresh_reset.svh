// Owed refreshes across a controller reset with REF_CFG.POSTPONE at 15

// Both ranks take row misses with RFM off, so the RAA counters climb at RAAIMT 1. RFM is then
// set with a long tRFM, and the pending RFMs go ahead of the pending refreshes, so each rank
// postpones up to its limit of 16. The long tRFM is the largest that the commit limit admits at
// tREFI 2,000 nCK with the short tRFC and tRFCsb, and POSTPONE goes in before the commit. We reset the controller there. After the reset each rank
// must show 16 owed (STATUS reads 15 for 15 or more) and pay 16 refreshes before its first ACT,
// and the DRAM model checks the postponement bound across the reset. Software then restores a
// short tRFM and RAAIMT 64, so the recovery RFMs are few and the first ACT comes soon. The
// same-bank run sets REF_SAME_BANK before any ACT and restores it after the reset, which puts
// the ranks in all-bank mode until they take it again.
localparam int unsigned OWED_POSTPONE = 15;
localparam int unsigned OWED_START = 16;
localparam int unsigned OWED_READS_SATURATED = 15;
localparam int unsigned OWED_REFI = 2000;
localparam int unsigned OWED_CLIMB_CYCLES = 20_000;
localparam int unsigned OWED_WAIT_LIMIT = 80_000;
localparam int unsigned OWED_AFTER_CYCLES = 30_000;
localparam int unsigned OWED_RAAMMT = 1023;

bit owed_stop = 0;

task automatic owed_feed(int unsigned cycles);
  line_t lines_0[$];
  line_t lines_1[$];
  line_t lines_2[$];
  line_t lines_3[$];
  random_lines(lines_0, 3000);
  random_lines(lines_1, 3000);
  random_lines(lines_2, 3000);
  random_lines(lines_3, 3000);
  sched_stop = 0;
  fork
    feed_reads(0, 8, lines_0);
    feed_reads(1, 8, lines_1);
    feed_reads(2, 8, lines_2);
    feed_reads(3, 8, lines_3);
    begin
      for (int unsigned i = 0; i < cycles && !owed_stop; i++) @(posedge clk);
      sched_stop = 1;
    end
  join
endtask

task automatic test_owed_refresh_reset(bit same_bank);
  timing_t         slow = limit_short_timing(OWED_REFI);
  timing_t         restored = limit_short_timing(OWED_REFI);
  logic     [31:0] ctrl;
  logic     [31:0] status;
  bit              reached = 0;
  bit              after = 0;
  bit              done = 0;
  int unsigned     owed_before     [RANKS];
  longint          model_before    [RANKS];
  int unsigned     owed_at_reset   [RANKS];
  int unsigned     paid            [RANKS];
  int unsigned     paid_at_act     [RANKS];
  bit              acted           [RANKS];
  longint unsigned first_act       [RANKS];
  longint          model_most      [RANKS];
  longint unsigned reset_end = 0;

  watchdog_limit = 300_000;
  do slow.rfm += 12'd1; while (limit_commit_ok(slow));
  slow.rfm -= 12'd1;
  foreach (paid[r]) begin
    paid[r] = 0;
    acted[r] = 0;
    first_act[r] = 0;
    paid_at_act[r] = 0;
    model_most[r] = 0;
  end

  fork
    // Refreshes paid after the reset, REFab and the least REFsb count of the sets alike
    begin
      int unsigned refsb[RANKS][BANKS_PER_GROUP];
      foreach (refsb[r, s]) refsb[r][s] = 0;
      while (!done) begin
        @(posedge clk);
        if (after && rst_n === 1'b1) begin
          for (int unsigned r = 0; r < RANKS; r++) begin
            longint owed = u_dram.owed_refreshes(r);
            if (owed > model_most[r]) model_most[r] = owed;
          end
          if (phy_cmd0_valid === 1'b1) begin
            int unsigned r = phy_cmd0_rank;
            case (cmd_e'(phy_cmd0_cmd))
              CMD_REFAB: paid[r]++;
              CMD_REFSB: begin
                int unsigned least;
                refsb[r][phy_cmd0_bank[BA_W-1:0]]++;
                least = refsb[r][0];
                for (int unsigned s = 1; s < BANKS_PER_GROUP; s++)
                  if (refsb[r][s] < least) least = refsb[r][s];
                if (least > 0) begin
                  paid[r]++;
                  foreach (refsb[r][s]) refsb[r][s]--;
                end
              end
              CMD_ACT: begin
                if (!acted[r]) begin
                  acted[r] = 1;
                  first_act[r] = cycle;
                  paid_at_act[r] = paid[r];
                end
              end
              default: ;
            endcase
          end
        end
      end
    end

    begin
      owed_stop = 0;
      start();
      set_refresh(1, same_bank, OWED_POSTPONE);
      $display("owed_refresh_reset: slow set %s", limit_text(slow, OWED_POSTPONE, maint_hit, same_bank));
      commit_timing(slow);
      reg_write(REG_RAA_CFG, (OWED_RAAMMT << 16) | 1);
      reg_read(REG_CTRL, ctrl);
      ctrl[CTRL_RFM_ENABLE] = 1'b0;
      reg_write(REG_CTRL, ctrl);

      // Counters climb with RFM off, then the RFMs hold the refreshes back
      fork
        owed_feed(OWED_CLIMB_CYCLES + OWED_WAIT_LIMIT);
        begin
          longint unsigned limit_cycle;
          wait_cycles(OWED_CLIMB_CYCLES);
          ctrl[CTRL_RFM_ENABLE] = 1'b1;
          reg_write(REG_CTRL, ctrl);
          limit_cycle = cycle + OWED_WAIT_LIMIT;
          while (!reached && cycle < limit_cycle) begin
            wait_cycles(100);
            reg_read(REG_STATUS, status);
            owed_before[0] = status[STATUS_OWED_R0+:4];
            owed_before[1] = status[STATUS_OWED_R1+:4];
            reached = owed_before[0] >= OWED_READS_SATURATED && owed_before[1] >= OWED_READS_SATURATED;
          end
          owed_stop = 1;
        end
      join
      foreach (model_before[r]) model_before[r] = u_dram.owed_refreshes(r);
      $display("[%0d] owed_refresh_reset: STATUS.OWED %0d and %0d, the DRAM model counts %0d and %0d owed, %s",
               cycle, owed_before[0], owed_before[1], model_before[0], model_before[1],
               reached ? "reset now" : "limit not reached");

      // Reset with the DRAM initialized. The DRAM model follows the timing registers back to
      // their reset values, which recovery runs on.
      fork
        reset_dut(WRDATA_DELAY + 2);
        begin
          wait (rst_n === 1'b0);
          @(posedge clk);
          @(posedge clk);
          u_dram.set_timing(TIMING_DEFAULT);
        end
      join
      reset_end = reset_end_cycle;
      after = 1;
      reg_read(REG_STATUS, status);
      owed_at_reset[0] = status[STATUS_OWED_R0+:4];
      owed_at_reset[1] = status[STATUS_OWED_R1+:4];

      // Software restores the latency, POSTPONE 15, a short tRFM and RAAIMT 64
      timing_active = restored;
      restore_registers();
      reg_write(REG_RAA_CFG, (OWED_RAAMMT << 16) | 64);
      enable_scheduling();
      resync_feed_counts();
      owed_stop = 0;
      owed_feed(OWED_AFTER_CYCLES);
      wait_quiet(100_000);
      done = 1;
    end
  join

  $display(
      "RESULT owed_refresh_reset: %s mode, POSTPONE %0d, STATUS.OWED %0d and %0d before the reset (model %0d and %0d), %0d and %0d right after it, %0d and %0d refreshes before the first ACT (cycles %0d and %0d after the reset), most owed by the model after it %0d and %0d, model bound additions %0d and %0d",
      same_bank ? "same-bank" : "all-bank", OWED_POSTPONE, owed_before[0], owed_before[1], model_before[0], model_before[1],
      owed_at_reset[0], owed_at_reset[1], paid_at_act[0], paid_at_act[1],
      acted[0] ? first_act[0] - reset_end : 0, acted[1] ? first_act[1] - reset_end : 0,
      model_most[0], model_most[1], u_dram.refresh_extra(0), u_dram.refresh_extra(1));

  if (!reached)
    fail($sformatf("STATUS.OWED reached only %0d and %0d before the reset, so the stimulus missed its purpose",
                   owed_before[0], owed_before[1]));
  for (int unsigned r = 0; r < RANKS; r++) begin
    if (owed_at_reset[r] != OWED_READS_SATURATED)
      fail($sformatf("STATUS.OWED_R%0d reads %0d right after the reset, expected %0d for the start at %0d",
                     r, owed_at_reset[r], OWED_READS_SATURATED, OWED_START));
    if (!acted[r]) fail($sformatf("no ACT of rank %0d after the reset", r));
    else if (paid_at_act[r] < OWED_START)
      fail($sformatf("first ACT of rank %0d after %0d refreshes since the reset, %0d owed", r,
                     paid_at_act[r], OWED_START));
  end
endtask
