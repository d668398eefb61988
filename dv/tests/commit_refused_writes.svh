// Shadow set, REF_CFG and REF_SAME_BANK writes refused during a timing commit

// T_commit of the interface specification (Timing commit), in cycles
function automatic int unsigned spec_commit_cycles(timing_t t);
  int unsigned close = (t.ras > t.cwl + 4 + t.wr) ? t.ras : t.cwl + 4 + t.wr;
  int unsigned maint = t.rfc;
  int unsigned payment = (t.rfc > 4 * t.rfcsb) ? t.rfc : 4 * t.rfcsb;
  if (t.rfcsb > maint) maint = t.rfcsb;
  if (t.rfm > maint) maint = t.rfm;
  if (t.drfm > maint) maint = t.drfm;
  return 83 + (close + t.rp + 2 * maint + 2 * payment + 3) / 4;
endfunction

function automatic timing_t refused_slow_timing();
  timing_t t = TIMING_DEFAULT;
  t.rcd = 8'd46;
  t.rp = 8'd46;
  t.ras = 8'd90;
  t.rc = 8'd136;
  t.faw = 8'd40;
  t.wr = 8'd80;
  t.rfc = 12'd760;
  t.rfcsb = 12'd340;
  return t;
endfunction

// A set that differs from t in every field
function automatic timing_t refused_other_timing(timing_t t);
  timing_t other = t;
  other.cl = t.cl + 8'd2;
  other.cwl = t.cwl + 8'd2;
  other.rcd = t.rcd + 8'd1;
  other.rp = t.rp + 8'd1;
  other.ras = t.ras + 8'd1;
  other.rc = t.rc + 8'd1;
  other.rrd_s = t.rrd_s + 8'd1;
  other.rrd_l = t.rrd_l + 8'd1;
  other.ccd_s = t.ccd_s + 8'd1;
  other.ccd_l = t.ccd_l + 8'd1;
  other.faw = t.faw + 8'd1;
  other.wtr_s = t.wtr_s + 8'd1;
  other.wtr_l = t.wtr_l + 8'd1;
  other.rtp = t.rtp + 8'd1;
  other.wr = t.wr + 8'd1;
  other.rtw = t.rtw + 8'd1;
  other.rank_turn = t.rank_turn + 8'd1;
  other.rfc = t.rfc + 12'd4;
  other.rfcsb = t.rfcsb + 12'd4;
  other.rfm = t.rfm + 12'd4;
  other.drfm = t.drfm + 12'd4;
  other.refi = t.refi - 16'd4;
  return other;
endfunction

// Every write of the refused kinds, each of which must get PSLVERR. The shadow words get the
// words of a set that differs in every field, REF_CFG another POSTPONE and CTRL the other refresh mode together with
// another DEMAND_ENABLE.
task automatic refused_writes(timing_t other, logic [31:0] ctrl, int unsigned postpone,
                              string phase);
  logic error;
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    u_apb.write_err(REG_T_BASE + index, timing_word(other, index), 4'hF, error);
    if (!error) fail($sformatf("%s: no PSLVERR writing T_%s", phase, timing_name(index)));
  end
  u_apb.write_err(REG_T_BASE, 32'h0, 4'h0, error);
  if (!error) fail($sformatf("%s: no PSLVERR writing T_CAS with no strobe", phase));
  u_apb.write_err(REG_REF_CFG, 32'(postpone == 2 ? 3 : 2), 4'hF, error);
  if (!error) fail($sformatf("%s: no PSLVERR writing REF_CFG", phase));
  u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_REF_SAME_BANK) ^ (32'h1 << CTRL_DEMAND_ENABLE),
                  4'hF, error);
  if (!error) fail($sformatf("%s: no PSLVERR writing CTRL with REF_SAME_BANK changed", phase));
endtask

// Writes that a commit leaves alone: COMMIT again, a CTRL write that keeps REF_SAME_BANK, and one
// whose REF_SAME_BANK bit is masked by its strobes
task automatic taken_writes(logic [31:0] ctrl, string phase);
  logic error;
  u_apb.write_err(REG_COMMIT, 32'h1, 4'hF, error);
  if (error) fail($sformatf("%s: PSLVERR writing COMMIT while it reads 1", phase));
  u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_DEMAND_ENABLE), 4'hF, error);
  if (error) fail($sformatf("%s: PSLVERR writing CTRL with REF_SAME_BANK kept", phase));
  u_apb.write_err(REG_CTRL, ctrl ^ (32'h1 << CTRL_REF_SAME_BANK), 4'b0010, error);
  if (error) fail($sformatf("%s: PSLVERR writing CTRL byte 1 alone", phase));
endtask

task automatic refused_expect(timing_t shadow, timing_t active, logic [31:0] ctrl,
                              int unsigned postpone, string phase);
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_T_BASE + index, timing_word(shadow, index), timing_mask(index),
               {phase, ": shadow set"});
    reg_expect(REG_A_BASE + index, timing_word(active, index), timing_mask(index),
               {phase, ": active set"});
  end
  reg_expect(REG_REF_CFG, 32'(postpone), 32'hF, {phase, ": REF_CFG"});
  reg_expect(REG_CTRL, ctrl, 32'h0000_03FF, {phase, ": CTRL"});
endtask

// COMMIT polled through STATUS, which also shows the end of recovery. Returns the cycles from
// the start of the count to the read that saw COMMIT at 0.
task automatic refused_wait_commit(longint unsigned write_cycle, bit after_recovery,
                                   output longint unsigned elapsed);
  logic [31:0] status;
  longint unsigned start_cycle = after_recovery ? 0 : write_cycle;
  do begin
    reg_read(REG_STATUS, status);
    if (start_cycle == 0 && !status[STATUS_RECOVERY] &&
        status[STATUS_OWED_R0+:4] <= ref_postpone + 1 && status[STATUS_OWED_R1+:4] <= ref_postpone + 1)
      start_cycle = cycle;
    if (cycle - write_cycle > 20_000) begin
      fail("COMMIT still reads 1 after 20,000 cycles");
      break;
    end
  end while (status[STATUS_COMMIT_BUSY]);
  elapsed = cycle - start_cycle;
endtask

task automatic test_commit_refused_writes();
  traffic_t        traffic = default_traffic();
  timing_t         slow = refused_slow_timing();
  logic     [31:0] ctrl;
  logic     [31:0] commit;
  longint unsigned write_cycle;
  longint unsigned elapsed;
  int unsigned     bound;
  int unsigned     refab_seen;
  bit              stop = 0;

  watchdog_limit = 300_000;
  start();
  make_hot_set(8, 8);
  u_axi.r_ready_pct = 80;
  u_axi.b_ready_pct = 80;

  // Commit under traffic. COMMIT goes in right after a REFab, so the commit lasts at least
  // tRFC (177 cycles) and the writes below fall inside it. The registers are read back after
  // the swap, since the reads would not fit in that window.
  fork
    begin
      traffic.operations = 100_000;
      for (int unsigned i = 0; i < traffic.operations && !stop; i++) begin
        throttle(traffic.backlog);
        if (!stop) random_request(traffic);
      end
    end
    begin
      wait_cycles(1500);
      program_shadow(slow);
      reg_read(REG_CTRL, ctrl);
      refab_seen = u_dram.cnt_refab;
      wait (u_dram.cnt_refab != refab_seen);
      reg_write(REG_COMMIT, 32'h1);
      write_cycle = cycle;
      bound = spec_commit_cycles(timing_active);
      refused_writes(refused_other_timing(slow), ctrl, ref_postpone, "commit under traffic");
      taken_writes(ctrl, "commit under traffic");
      reg_read(REG_COMMIT, commit);
      if (!commit[0]) fail("COMMIT read 0 before the writes were done");
      refused_wait_commit(write_cycle, 0, elapsed);
      $display("RESULT commit_refused_writes: commit under traffic took %0d cycles to the read of 0, T_commit %0d",
               elapsed, bound);
      if (elapsed > bound + 2) fail($sformatf("commit took %0d cycles, T_commit %0d", elapsed, bound));
      u_dram.begin_timing_change(slow);
      u_dram.end_timing_change();
      timing_active = slow;
      ctrl ^= 32'h1 << CTRL_DEMAND_ENABLE;
      refused_expect(slow, slow, ctrl, ref_postpone, "after the commit");
      reg_write(REG_CTRL, ctrl ^ (32'h1 << CTRL_DEMAND_ENABLE));
      ctrl ^= 32'h1 << CTRL_DEMAND_ENABLE;
      wait_cycles(2000);
      stop = 1;
    end
  join
  wait_quiet();
  wait_host_idle();
  check_backdoor();

  // Commit written during recovery, counted from the end of recovery
  fork
    reset_dut(WRDATA_DELAY + 2);
    begin
      wait (rst_n === 1'b0);
      @(posedge clk);
      @(posedge clk);
      u_dram.set_timing(TIMING_DEFAULT);
    end
  join
  timing_active = TIMING_DEFAULT;
  set_rd_latency(rd_latency);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_REF_ENABLE] = ref_enable;
  ctrl[CTRL_REF_SAME_BANK] = ref_same_bank;
  reg_write(REG_CTRL, ctrl);
  reg_write(REG_REF_CFG, ref_postpone);
  program_shadow(slow);
  reg_write(REG_COMMIT, 32'h1);
  write_cycle = cycle;
  bound = spec_commit_cycles(timing_active);
  refused_writes(refused_other_timing(slow), ctrl, ref_postpone, "commit in recovery");
  refused_expect(slow, TIMING_DEFAULT, ctrl, ref_postpone, "during the recovery commit");
  taken_writes(ctrl, "commit in recovery");
  reg_read(REG_COMMIT, commit);
  if (!commit[0]) fail("COMMIT read 0 in recovery before the writes were done");
  refused_wait_commit(write_cycle, 1, elapsed);
  $display("RESULT commit_refused_writes: commit in recovery took %0d cycles from the end of recovery to the read of 0, T_commit %0d",
           elapsed, bound);
  if (elapsed > bound + 2) fail($sformatf("commit took %0d cycles, T_commit %0d", elapsed, bound));
  u_dram.begin_timing_change(slow);
  u_dram.end_timing_change();
  timing_active = slow;
  ctrl ^= 32'h1 << CTRL_DEMAND_ENABLE;
  refused_expect(slow, slow, ctrl, ref_postpone, "after the recovery commit");
  enable_scheduling();
  wait_recovered();

  traffic.operations = 300;
  random_traffic(traffic);
  wait_host_idle();
  check_backdoor();
endtask
