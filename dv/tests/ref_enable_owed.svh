// Refreshes owed at a clear of REF_ENABLE, and a mode take while REF_ENABLE is clear

// Drain bounds of one owed refresh at the default set and the reset MAINT_HIT, in cycles:
// t_close + tM + t_ref with t_ref of all-bank mode, and with the larger t_ref of same-bank mode
// while a rank has still to take a change of REF_SAME_BANK
localparam int unsigned OWED_T_CLOSE_NCK = 8608;
localparam int unsigned OWED_DRAIN_ALL_BANK = (OWED_T_CLOSE_NCK + 708 + 708) / NCK_PER_CYCLE;
localparam int unsigned OWED_DRAIN_SAME_BANK = (OWED_T_CLOSE_NCK + 708 + 4 * 312) / NCK_PER_CYCLE;
localparam int unsigned OWED_AFTER_SET = 10;

typedef struct {
  longint unsigned cycle;
  int unsigned     rank;
  cmd_e            cmd;
  int unsigned     set;
} owed_refresh_t;

bit              owed_watch = 0;
owed_refresh_t   owed_refreshes[$];
longint unsigned owed_write_end;

always @(posedge clk) begin : owed_monitor
  if (owed_watch && rst_n && phy_cmd0_valid &&
      (phy_cmd0_cmd == CMD_REFAB || phy_cmd0_cmd == CMD_REFSB))
    owed_refreshes.push_back('{cycle, phy_cmd0_rank, cmd_e'(phy_cmd0_cmd), phy_cmd0_bank[BA_W-1:0]});
  if (psel && penable && pready && pwrite && paddr == REG_CTRL) owed_write_end = cycle;
end

// Refreshes a rank has paid in cycles before at: every REFab, and every REFsb of set 3 that
// closes a round
function automatic int unsigned owed_paid_before(int unsigned rank, longint unsigned at);
  int unsigned paid = 0;
  foreach (owed_refreshes[i])
    if (owed_refreshes[i].rank == rank && owed_refreshes[i].cycle < at &&
        (owed_refreshes[i].cmd == CMD_REFAB || owed_refreshes[i].set == BANKS_PER_GROUP - 1))
      paid++;
  return paid;
endfunction

// Due cycles as the timer places them when it holds its count while REF_ENABLE reads 0: tREFI
// apart in the cycles up to the clear's write, and on after the set by what was left of the
// interval
function automatic int unsigned owed_dues_before(longint unsigned first_due,
                                                 longint unsigned clear_end,
                                                 longint unsigned set_end, longint unsigned at);
  longint unsigned interval = TIMING_DEFAULT.refi / NCK_PER_CYCLE;
  longint unsigned due = first_due;
  int unsigned     dues = 0;
  forever begin
    longint unsigned placed = (due > clear_end) ? due + (set_end - clear_end) : due;
    if (placed >= at) break;
    dues++;
    due += interval;
  end
  return dues;
endfunction

// Every STATUS read must show the refreshes due less those paid
task automatic owed_check_status(longint unsigned first_due, longint unsigned clear_end,
                                 longint unsigned set_end, string name);
  logic [31:0]     status;
  longint unsigned at;
  @(posedge clk);
  #1;
  at = cycle + 1;
  reg_read(REG_STATUS, status);
  for (int unsigned r = 0; r < RANKS; r++) begin
    int unsigned due = owed_dues_before(first_due, clear_end, set_end, at);
    int unsigned paid = owed_paid_before(r, at);
    int unsigned owed = status[(r == 0 ? STATUS_OWED_R0 : STATUS_OWED_R1)+:4];
    if (owed != due - paid)
      fail($sformatf("%s: STATUS.OWED_R%0d reads %0d in cycle %0d, with %0d refreshes due and %0d paid",
                     name, r, owed, at, due, paid));
  end
endtask

task automatic owed_write_ctrl(bit enable, bit same_bank, string what);
  logic [31:0] ctrl;
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_REF_ENABLE] = enable;
  ctrl[CTRL_REF_SAME_BANK] = same_bank;
  reg_write_taken(REG_CTRL, ctrl, what);
  ref_enable = enable;
  ref_same_bank = same_bank;
  u_dram.set_refresh(enable, same_bank, ref_postpone);
endtask

// A rank owes the refresh that falls due in the last cycle of the clear's access phase, and
// REF_ENABLE is set again ten cycles later. The owed refresh must be paid within the drain
// bound, and the interval that was running goes on after the set.
task automatic test_ref_enable_keep_owed();
  longint unsigned interval = TIMING_DEFAULT.refi / NCK_PER_CYCLE;
  longint unsigned first_due;
  longint unsigned due;
  longint unsigned launch;
  longint unsigned clear_end;
  longint unsigned set_end;
  logic     [31:0] ctrl;
  int unsigned     lead;

  watchdog_limit = 4 * interval + 40_000;
  start();

  owed_refreshes.delete();
  owed_watch = 1;
  first_due = init_cycle + interval;

  // Lead of the CTRL write from its launch to the last cycle of its access phase
  @(posedge clk);
  #1;
  launch = cycle;
  reg_read(REG_CTRL, ctrl);
  @(posedge clk);
  #1;
  launch = cycle;
  reg_write_taken(REG_CTRL, ctrl, "CTRL unchanged");
  lead = int'(owed_write_end - launch);

  due = first_due + interval;
  race_wait_until(due - 40);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_REF_ENABLE] = 1'b0;
  race_wait_until(due - lead);
  reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_ENABLE clear");
  clear_end = owed_write_end;
  ref_enable = 0;
  u_dram.set_refresh(0, ref_same_bank, ref_postpone);
  if (clear_end != due)
    fail($sformatf("bench fault: the clear ended in cycle %0d, not in the due cycle %0d",
                   clear_end, due));
  for (int unsigned r = 0; r < RANKS; r++)
    if (owed_dues_before(first_due, clear_end, clear_end, clear_end + 1) -
        owed_paid_before(r, clear_end + 1) != 1)
      fail($sformatf("rank %0d does not owe one refresh when the clear takes effect", r));

  race_wait_until(clear_end + OWED_AFTER_SET);
  ctrl[CTRL_REF_ENABLE] = 1'b1;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_ENABLE set");
  set_end = owed_write_end;
  ref_enable = 1;
  u_dram.set_refresh(1, ref_same_bank, ref_postpone);

  // Owed counts while the refresh is paid, and across the next due cycle
  repeat (8) owed_check_status(first_due, clear_end, set_end, "keep owed");
  race_wait_until(clear_end + 1 + OWED_DRAIN_ALL_BANK);
  for (int unsigned r = 0; r < RANKS; r++)
    if (owed_paid_before(r, clear_end + 2 + OWED_DRAIN_ALL_BANK) -
        owed_paid_before(r, clear_end + 1) < 1)
      fail($sformatf("rank %0d paid no refresh within %0d cycles of the clear that took effect owing one",
                     r, OWED_DRAIN_ALL_BANK));
  race_wait_until(set_end + interval + 200);
  repeat (4) owed_check_status(first_due, clear_end, set_end, "keep owed");
  owed_watch = 0;
  pass();
endtask

// A rank in same-bank mode owes one refresh and has issued the REFsb of sets 0 and 1 when a
// write clears REF_ENABLE and REF_SAME_BANK. It must issue the REFsb of sets 2 and 3 within the
// drain bound and then take all-bank mode, so its next refresh is a REFab.
task automatic test_ref_enable_mode_take();
  longint unsigned interval = TIMING_DEFAULT.refi / NCK_PER_CYCLE;
  longint unsigned first_due;
  longint unsigned clear_end;
  longint unsigned set_end;
  logic     [31:0] ctrl;
  bit              found;
  int unsigned     partial;

  watchdog_limit = 5 * interval + 40_000;
  start();
  owed_refreshes.delete();
  owed_watch = 1;
  first_due = init_cycle + interval;
  owed_write_ctrl(1, 1, "CTRL.REF_SAME_BANK set");

  // The clear goes out as soon as rank 0 has issued the REFsb of set 1 in the first round
  found = 0;
  while (!found) begin
    @(posedge clk);
    #1;
    foreach (owed_refreshes[i])
      if (owed_refreshes[i].rank == 0 && owed_refreshes[i].cmd == CMD_REFSB &&
          owed_refreshes[i].set == 1)
        found = 1;
    if (cycle > first_due + interval) begin
      fail("rank 0 issued no REFsb of set 1 in its first same-bank round");
      return;
    end
  end
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_REF_ENABLE] = 1'b0;
  ctrl[CTRL_REF_SAME_BANK] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_ENABLE and REF_SAME_BANK clear");
  clear_end = owed_write_end;
  ref_enable = 0;
  ref_same_bank = 0;
  u_dram.set_refresh(0, 0, ref_postpone);

  race_wait_until(clear_end + 2 + OWED_DRAIN_SAME_BANK);
  partial = 0;
  for (int unsigned r = 0; r < RANKS; r++) begin
    int unsigned sets_before = 0;
    int unsigned next_set;
    longint unsigned last_refsb = 0;
    string seen = "";
    foreach (owed_refreshes[i])
      if (owed_refreshes[i].rank == r && owed_refreshes[i].cycle <= clear_end + 1) sets_before++;
    if (sets_before % BANKS_PER_GROUP == 0) continue;
    partial++;
    next_set = sets_before % BANKS_PER_GROUP;
    foreach (owed_refreshes[i]) begin
      if (owed_refreshes[i].rank != r || owed_refreshes[i].cycle <= clear_end + 1) continue;
      seen = {seen, $sformatf(" %s set %0d in cycle %0d", (owed_refreshes[i].cmd == CMD_REFAB) ?
                              "REFab" : "REFsb", owed_refreshes[i].set, owed_refreshes[i].cycle)};
      if (owed_refreshes[i].cmd == CMD_REFSB && owed_refreshes[i].set == next_set &&
          next_set < BANKS_PER_GROUP) begin
        next_set++;
        last_refsb = owed_refreshes[i].cycle;
      end
    end
    if (next_set != BANKS_PER_GROUP)
      fail($sformatf("rank %0d: after the clear in the middle of its round (%0d REFsb issued) the refresh commands within %0d cycles are%s",
                     r, sets_before % BANKS_PER_GROUP, OWED_DRAIN_SAME_BANK,
                     (seen == "") ? " none" : seen));
  end

  if (partial == 0) fail("no rank was in the middle of its round at the clear, so the stimulus missed its purpose");

  // After the set the rank refreshes in all-bank mode
  owed_write_ctrl(1, 0, "CTRL.REF_ENABLE set");
  set_end = owed_write_end;
  race_wait_until(set_end + interval + 200);
  for (int unsigned r = 0; r < RANKS; r++) begin
    bit refab = 0;
    foreach (owed_refreshes[i])
      if (owed_refreshes[i].rank == r && owed_refreshes[i].cycle > set_end) begin
        if (owed_refreshes[i].cmd != CMD_REFAB)
          fail($sformatf("rank %0d: REFsb of set %0d in cycle %0d after REF_SAME_BANK was cleared",
                         r, owed_refreshes[i].set, owed_refreshes[i].cycle));
        refab = 1;
      end
    if (!refab) fail($sformatf("rank %0d: no REFab in the interval after REF_ENABLE was set", r));
  end
  owed_watch = 0;
  pass();
endtask
