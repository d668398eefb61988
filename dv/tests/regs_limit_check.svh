// Programming limits at their boundaries, for COMMIT and for each checked direct write

// The postponement limit of the interface specification (Timing commit, Programming limits),
// written out from the text: close of every bank of a rank plus one refresh, in nCK
function automatic int unsigned regs_postpone_need(timing_t t, int unsigned maint_hit,
                                                    bit same_bank);
  int unsigned spread = (t.cl > t.cwl) ? t.cl - t.cwl : t.cwl - t.cl;
  int unsigned write_to_read = t.cwl + 4 + t.wtr_l;
  int unsigned write_recovery = t.cwl + 4 + t.wr;
  int unsigned pair = ((t.ccd_l > t.rtw) ? t.ccd_l : t.rtw) +
      ((t.ccd_l > write_to_read) ? t.ccd_l : write_to_read);
  int unsigned other = 4 + t.rank_turn + spread;
  int unsigned step;
  int unsigned open;
  if (t.rtw > other) other = t.rtw;
  step = pair + 2 * (other + 4);
  open = t.rcd + 16 * (maint_hit + 1) * step + ((t.rtp > write_recovery) ? t.rtp : write_recovery);
  if (t.ras > open) open = t.ras;
  return open + t.rp + 256 + (same_bank ? 4 * t.rfcsb : t.rfc);
endfunction

// T_commit of the interface specification (Timing commit), in cycles
function automatic int unsigned regs_commit_cycles(timing_t t);
  int unsigned open = (t.ras > t.cwl + 4 + t.wr) ? t.ras : t.cwl + 4 + t.wr;
  int unsigned maint = t.rfc;
  int unsigned payment = (t.rfc > 4 * t.rfcsb) ? t.rfc : 4 * t.rfcsb;
  if (t.rfcsb > maint) maint = t.rfcsb;
  if (t.rfm > maint) maint = t.rfm;
  if (t.drfm > maint) maint = t.drfm;
  return 83 + (open + t.rp + 2 * maint + 2 * payment + 3) / 4;
endfunction

function automatic bit regs_met(timing_t t, int unsigned postpone, int unsigned maint_hit,
                                 bit same_bank, bit enable);
  int unsigned intervals = (postpone == 0) ? 1 : postpone;
  return !enable || (4 * regs_commit_cycles(t) < t.refi &&
                     intervals * t.refi > regs_postpone_need(t, maint_hit, same_bank));
endfunction

// MAINT_HIT as last written
int unsigned regs_maint_hit = 4;

// Every register that a refused write could have changed
typedef struct {
  logic [11:0] offset;
  logic [31:0] mask;
  logic [31:0] value;
} regs_snap_t;

task automatic regs_snapshot(output regs_snap_t snap[$]);
  reg_desc_t table_list[$];
  logic [31:0] value;
  snap.delete();
  register_table(table_list);
  foreach (table_list[i]) begin
    reg_desc_t entry = table_list[i];
    if (entry.access == ACC_RW || entry.offset == REG_COMMIT ||
        (entry.offset >= REG_A_BASE && entry.offset < REG_A_BASE + 12'(4 * TIMING_REGS))) begin
      reg_read(entry.offset, value);
      snap.push_back('{entry.offset, entry.mask, value});
    end
  end
endtask

task automatic regs_expect_unchanged(regs_snap_t saved[$], string what);
  foreach (saved[i])
    reg_expect(saved[i].offset, saved[i].value, saved[i].mask, {what, ": register after the refusal"});
endtask

// One write of a checked register with its expected outcome. A refusal must leave every
// register as it was.
task automatic regs_write(logic [11:0] offset, logic [31:0] data, bit expect_refused,
                           string what);
  regs_snap_t saved[$];
  logic        error;
  if (expect_refused) regs_snapshot(saved);
  u_apb.write_err(offset, data, 4'hF, error);
  $display("[%0d] regs_limit_check: %s %s", cycle, what, error ? "refused" : "taken");
  if (error != expect_refused)
    fail($sformatf("%s: PSLVERR %0d, expected %0d", what, error, expect_refused));
  if (expect_refused) regs_expect_unchanged(saved, what);
endtask

// A COMMIT of a set with its expected outcome. An accepted set is waited for and handed to the
// DRAM model.
task automatic regs_commit(timing_t timing, bit expect_refused, string what);
  logic [31:0] commit;
  longint unsigned begin_cycle;
  bit          in_limit = regs_met(timing, ref_postpone, regs_maint_hit, ref_same_bank, ref_enable);
  if (in_limit == expect_refused)
    fail($sformatf("%s: the stimulus is on the wrong side of the limit", what));
  program_shadow(timing);
  regs_write(REG_COMMIT, 32'h1, expect_refused, what);
  if (expect_refused) return;
  begin_cycle = cycle;
  do begin
    reg_read(REG_COMMIT, commit);
    if (cycle - begin_cycle > 20_000) fail($sformatf("%s: COMMIT still reads 1", what));
  end while (commit[0]);
  u_dram.begin_timing_change(timing);
  u_dram.end_timing_change();
  timing_active = timing;
endtask

task automatic regs_set_postpone(int unsigned postpone, bit expect_refused, string what);
  bit in_limit = regs_met(timing_active, postpone, regs_maint_hit, ref_same_bank, ref_enable);
  if (in_limit == expect_refused)
    fail($sformatf("%s: the stimulus is on the wrong side of the limit", what));
  regs_write(REG_REF_CFG, 32'(postpone), expect_refused, what);
  if (!expect_refused) begin
    ref_postpone = postpone;
    u_dram.set_refresh(ref_enable, ref_same_bank, ref_postpone);
  end
endtask

task automatic regs_set_maint_hit(int unsigned maint_hit, bit expect_refused, string what);
  bit in_limit = regs_met(timing_active, ref_postpone, maint_hit, ref_same_bank, ref_enable);
  if (in_limit == expect_refused)
    fail($sformatf("%s: the stimulus is on the wrong side of the limit", what));
  regs_write(REG_HIT_LIMIT, {16'd0, 8'(maint_hit), 8'(HIT_LIMIT_RESET)}, expect_refused, what);
  if (!expect_refused) regs_maint_hit = maint_hit;
endtask

task automatic regs_set_ctrl(bit enable, bit same_bank, bit expect_refused, string what);
  logic [31:0] ctrl;
  bit in_limit = regs_met(timing_active, ref_postpone, regs_maint_hit, same_bank, enable);
  if (in_limit == expect_refused)
    fail($sformatf("%s: the stimulus is on the wrong side of the limit", what));
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_REF_ENABLE] = enable;
  ctrl[CTRL_REF_SAME_BANK] = same_bank;
  regs_write(REG_CTRL, ctrl, expect_refused, what);
  if (!expect_refused) begin
    ref_enable = enable;
    ref_same_bank = same_bank;
    u_dram.set_refresh(ref_enable, ref_same_bank, ref_postpone);
  end
endtask

task automatic test_regs_limit_check();
  timing_t     timing = TIMING_DEFAULT;
  int unsigned tight;
  logic [31:0] ctrl;
  logic [31:0] commit;

  watchdog_limit = 200_000;
  start();
  regs_maint_hit = 4;

  // Commit limit: 4 x T_commit is 4,400 nCK at the default set, and POSTPONE 4 keeps the
  // postponement limit clear of it
  tight = 4 * regs_commit_cycles(TIMING_DEFAULT);
  timing.refi = 16'(tight);
  regs_commit(timing, 1, "COMMIT at tREFI = 4 x T_commit");
  timing.refi = 16'(tight + 1);
  regs_commit(timing, 0, "COMMIT at tREFI = 4 x T_commit + 1");

  // Postponement limit at POSTPONE 1 on the short set: t_close + t_ref is 8,648 nCK
  regs_commit(TIMING_DEFAULT, 0, "COMMIT of the default set");
  regs_set_postpone(1, 0, "REF_CFG POSTPONE 1 under the default set");
  tight = regs_postpone_need(limit_short_timing(0), regs_maint_hit, 0);
  regs_commit(limit_short_timing(tight), 1, "COMMIT at tREFI = t_close + t_ref");
  regs_commit(limit_short_timing(tight + 1), 0, "COMMIT at tREFI = t_close + t_ref + 1");

  // POSTPONE against the active set: at tREFI half the need, 2 passes and 1 does not
  regs_set_postpone(2, 0, "REF_CFG POSTPONE 2");
  regs_commit(limit_short_timing(tight / 2 + 1), 0, "COMMIT at half the need at POSTPONE 2");
  regs_set_postpone(1, 1, "REF_CFG POSTPONE 1 at half the need");
  regs_set_postpone(0, 1, "REF_CFG POSTPONE 0 at half the need");
  regs_set_postpone(3, 0, "REF_CFG POSTPONE 3");
  regs_set_postpone(2, 0, "REF_CFG POSTPONE 2 again");

  // MAINT_HIT against the active set: each step adds 16 x t_step to the close
  regs_set_maint_hit(3, 0, "HIT_LIMIT MAINT_HIT 3");
  regs_set_maint_hit(5, 1, "HIT_LIMIT MAINT_HIT 5");
  regs_set_maint_hit(4, 0, "HIT_LIMIT MAINT_HIT 4");

  // Same-bank mode adds 4 x tRFCsb - tRFC = 24 nCK, which the 2 nCK of margin cannot take
  regs_set_ctrl(1, 1, 1, "CTRL REF_SAME_BANK 1");
  regs_set_ctrl(1, 0, 0, "CTRL REF_SAME_BANK 0");

  // With refresh off any set is taken, and turning refresh on is then checked
  regs_set_ctrl(0, 0, 0, "CTRL REF_ENABLE 0");
  regs_commit(limit_short_timing(700), 0, "COMMIT at tREFI 700 nCK with refresh off");
  regs_set_ctrl(1, 0, 1, "CTRL REF_ENABLE 1 at tREFI 700 nCK");
  regs_commit(limit_short_timing(tight / 2 + 1), 0, "COMMIT at half the need with refresh off");
  regs_set_ctrl(1, 0, 0, "CTRL REF_ENABLE 1 at half the need");
  regs_commit(limit_short_timing(tight / 2), 1, "COMMIT at 2 x tREFI = t_close + t_ref");

  // Writes locked out by a commit. A commit written during recovery lasts until the recovery
  // refreshes are paid, which leaves room for the writes.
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
  ref_enable = 1;
  ref_same_bank = 0;
  ref_postpone = 4;
  regs_maint_hit = 4;
  u_dram.set_refresh(ref_enable, ref_same_bank, ref_postpone);
  set_rd_latency(rd_latency);
  program_shadow(TIMING_DEFAULT);
  reg_write(REG_COMMIT, 32'h1);
  reg_read(REG_CTRL, ctrl);
  regs_write(REG_HIT_LIMIT, HIT_LIMIT_RESET, 1, "HIT_LIMIT while COMMIT reads 1");
  regs_write(REG_REF_CFG, 32'd4, 1, "REF_CFG while COMMIT reads 1");
  regs_write(REG_CTRL, ctrl ^ (32'h1 << CTRL_RFM_ENABLE), 1, "CTRL RFM_ENABLE while COMMIT reads 1");
  regs_write(REG_CTRL, ctrl ^ (32'h1 << CTRL_REF_ENABLE), 1, "CTRL REF_ENABLE while COMMIT reads 1");
  regs_write(REG_CTRL, ctrl ^ (32'h1 << CTRL_DEMAND_ENABLE), 0,
              "CTRL DEMAND_ENABLE while COMMIT reads 1");
  reg_read(REG_COMMIT, commit);
  if (!commit[0]) fail("COMMIT read 0 before the locked writes were done");
  regs_write(REG_CTRL, ctrl, 0, "CTRL DEMAND_ENABLE back while COMMIT reads 1");
  enable_scheduling();
  wait_recovered();
  do reg_read(REG_COMMIT, commit); while (commit[0]);
endtask
