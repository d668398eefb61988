// Refresh postponement bound under random traffic, in same-bank mode and across a T_REFI commit

localparam int unsigned BOUND_REFI2 = 4680;
localparam int unsigned BOUND_INTERVALS = 30;
localparam int unsigned BOUND_POLL_CYCLES = 97;
localparam int unsigned BOUND_CHOSEN_CYCLES = 8;
localparam int unsigned BOUND_TICK_SLACK = 8;
localparam int unsigned BOUND_OWED_WAIT_TICKS = 40;
localparam int unsigned BOUND_AFTER_TICKS = 16;
localparam int unsigned BOUND_CLIMB_CYCLES = 20_000;
localparam int unsigned BOUND_SLOW_RFM = 1500;
localparam int unsigned BOUND_SHORT_RFM = 800;

// Owed counts come from the DRAM model, which places ticks tREFI apart from the rise of
// phy_init_done and, after a commit that shortens T_REFI, places the first new tick one old
// interval after the last old one. The specification does not say where the controller places
// it. When the swap comes less than one new interval after the last tick, the model's placement
// is the latest of the readings (old interval first, new interval from the last tick, new
// interval from the swap), so a count above the bound here is above it under every reading.
bit              bound_monitor = 0;
bit              bound_stop = 0;
longint          bound_most       [RANKS];
longint unsigned bound_most_cycle [RANKS];
int unsigned     bound_refab      [RANKS];
int unsigned     bound_refsb      [RANKS][BANKS_PER_GROUP];
int unsigned     bound_acts       [RANKS];
int unsigned     bound_ticks = 0;
longint          bound_last_ticks = 0;
longint unsigned bound_tick_cycles[$];
int unsigned     bound_status_reads = 0;
int unsigned     bound_status_over = 0;
int unsigned     bound_status_most [RANKS];
string           bound_status_text = "";

// Commands inside a commit, with the model's owed count before each refresh
typedef struct {
  longint unsigned cycle;
  int unsigned     rank;
  cmd_e            cmd;
  longint          owed_before;
} bound_event_t;

bit              bound_in_commit = 0;
bound_event_t    bound_commit_events[$];

function automatic int unsigned bound_paid(int unsigned rank);
  int unsigned least = bound_refsb[rank][0];
  for (int unsigned s = 1; s < BANKS_PER_GROUP; s++)
    if (bound_refsb[rank][s] < least) least = bound_refsb[rank][s];
  return bound_refab[rank] + least;
endfunction

function automatic void bound_reset_counts();
  for (int unsigned r = 0; r < RANKS; r++) begin
    bound_most[r] = 0;
    bound_most_cycle[r] = 0;
    bound_refab[r] = 0;
    bound_acts[r] = 0;
    bound_status_most[r] = 0;
    for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) bound_refsb[r][s] = 0;
  end
  bound_ticks = 0;
  bound_last_ticks = 0;
  bound_tick_cycles.delete();
  bound_commit_events.delete();
endfunction

// At the falling edge the model has taken every command up to the last rising edge, and the
// pins show the command it takes at the next one. Ticks are the owed count plus the refreshes
// paid, which holds because the counts start together at the rise of phy_init_done.
function automatic void bound_sample();
  longint      owed[RANKS];
  longint      ticks;
  int unsigned rank = phy_cmd0_rank;
  cmd_e        cmd = cmd_e'(phy_cmd0_cmd);
  for (int unsigned r = 0; r < RANKS; r++) begin
    owed[r] = u_dram.owed_refreshes(r);
    if (owed[r] > bound_most[r]) begin
      bound_most[r] = owed[r];
      bound_most_cycle[r] = cycle;
      if (owed[r] > ref_postpone + 1)
        $display("[%0d] bound: rank %0d owes %0d, POSTPONE + 1 is %0d", cycle, r, owed[r],
                 ref_postpone + 1);
    end
  end
  ticks = owed[0] + longint'(bound_paid(0));
  if (ticks > bound_last_ticks) begin
    bound_ticks += int'(ticks - bound_last_ticks);
    bound_tick_cycles.push_back(cycle);
    bound_last_ticks = ticks;
  end

  if (phy_cmd0_valid !== 1'b1) return;
  if (bound_in_commit && cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFM, CMD_DRFM})
    bound_commit_events.push_back('{cycle, rank, cmd, owed[rank]});
  case (cmd)
    CMD_ACT: bound_acts[rank]++;
    CMD_REFAB: bound_refab[rank]++;
    CMD_REFSB: bound_refsb[rank][phy_cmd0_bank[BA_W-1:0]]++;
    default: ;
  endcase
endfunction

always @(negedge clk) if (bound_monitor && rst_n === 1'b1) bound_sample();

task automatic bound_wait_tick();
  int unsigned seen = bound_ticks;
  while (bound_ticks == seen) @(posedge clk);
endtask

task automatic bound_poll_status();
  logic [31:0] status;
  while (!bound_stop) begin
    wait_cycles(BOUND_POLL_CYCLES);
    reg_read(REG_STATUS, status);
    bound_status_reads++;
    for (int unsigned r = 0; r < RANKS; r++) begin
      int unsigned owed = status[(r == 0 ? STATUS_OWED_R0 : STATUS_OWED_R1)+:4];
      if (owed > bound_status_most[r]) bound_status_most[r] = owed;
      if (owed > ref_postpone + 1) begin
        if (bound_status_over == 0)
          bound_status_text = $sformatf("STATUS.OWED_R%0d reads %0d in cycle %0d, POSTPONE + 1 is %0d",
                                        r, owed, cycle, ref_postpone + 1);
        bound_status_over++;
      end
    end
  end
endtask

task automatic bound_traffic(traffic_t traffic);
  while (!bound_stop) begin
    throttle(traffic.backlog);
    if (!bound_stop) random_request(traffic);
    if (rand_pct(20)) wait_cycles(rand_below(8));
  end
endtask

function automatic traffic_t bound_default_traffic();
  traffic_t traffic = default_traffic();
  traffic.hot_pct = 20;
  traffic.backlog = 8;
  return traffic;
endfunction

task automatic bound_check_most(string name);
  for (int unsigned r = 0; r < RANKS; r++)
    if (bound_most[r] > ref_postpone + 1)
      fail($sformatf("%s: rank %0d owed %0d refreshes in cycle %0d, above POSTPONE + 1 = %0d", name, r,
                     bound_most[r], bound_most_cycle[r], ref_postpone + 1));
  if (bound_status_over != 0)
    fail($sformatf("%s: %0d STATUS reads above the bound, the first: %s", name, bound_status_over,
                   bound_status_text));
endtask

// Same-bank mode at tREFI2 under random reads and writes over both ranks. At POSTPONE 0 and 1
// the default set at tREFI2 lies outside the postponement limit with the reset MAINT_HIT, so
// MAINT_HIT goes first to the largest value that the limit accepts there.
task automatic test_refresh_bound_samebank(int unsigned postpone, string name);
  timing_t         timing = TIMING_DEFAULT;
  traffic_t        traffic = bound_default_traffic();
  commit_run_t     run;
  int unsigned     refi = BOUND_REFI2;
  int unsigned     intervals = BOUND_INTERVALS;
  int unsigned     least_refsb [RANKS];
  longint unsigned begin_cycle;

  if ($value$plusargs("BOUND_REFI=%d", refi)) $display("%s: tREFI %0d nCK from the command line", name, refi);
  void'($value$plusargs("BOUND_INTERVALS=%d", intervals));
  timing.refi = 16'(refi);
  watchdog_limit = (intervals + 8) * refi / NCK_PER_CYCLE + TIMING_DEFAULT.refi / NCK_PER_CYCLE + 150_000;

  // Power-up, so no recovery refreshes are owed. The mode goes in before any ACT, and the commit
  // follows the first tick, so the swap comes well inside one new interval after it.
  start();
  bound_reset_counts();
  bound_monitor = 1;
  limit_fit_hits(timing, postpone, 1, name);
  set_refresh(1, 1, postpone);
  bound_wait_tick();
  commit_checked(timing, run);
  $display("%s: tREFI2 commit %s", name, commit_run_text(run));
  if (run.late) fail($sformatf("%s: COMMIT did not read 0 within T_commit: %s", name, commit_run_text(run)));
  if (run.done > bound_tick_cycles[$] + refi / NCK_PER_CYCLE)
    fail($sformatf("%s: bench fault, the swap came %0d cycles after the last tick", name,
                   run.done - bound_tick_cycles[$]));

  make_hot_set(16, 4);
  begin_cycle = cycle;
  bound_stop = 0;
  fork
    bound_traffic(traffic);
    bound_poll_status();
    begin
      int unsigned first = bound_ticks;
      while (bound_ticks < first + intervals) bound_wait_tick();
      bound_stop = 1;
    end
  join
  wait_quiet(100_000);
  bound_monitor = 0;

  foreach (least_refsb[r]) begin
    least_refsb[r] = bound_refsb[r][0];
    for (int unsigned s = 1; s < BANKS_PER_GROUP; s++)
      if (bound_refsb[r][s] < least_refsb[r]) least_refsb[r] = bound_refsb[r][s];
  end
  $display(
      "RESULT %s: same-bank mode, POSTPONE %0d, tREFI2 %0d nCK, %0d ticks in %0d cycles, most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads, %0d and %0d ACT, least REFsb per set %0d and %0d, REFab %0d and %0d",
      name, postpone, refi, bound_ticks, cycle - begin_cycle, bound_most[0], bound_most[1],
      bound_status_most[0], bound_status_most[1], bound_status_reads, bound_acts[0], bound_acts[1],
      least_refsb[0], least_refsb[1], bound_refab[0], bound_refab[1]);

  bound_check_most(name);
  for (int unsigned r = 0; r < RANKS; r++) begin
    if (bound_acts[r] < 20 * intervals)
      fail($sformatf("%s: only %0d ACT to rank %0d, so the traffic missed its purpose", name,
                     bound_acts[r], r));
    if (bound_refab[r] != 0) fail($sformatf("%s: %0d REFab of rank %0d in same-bank mode", name, bound_refab[r], r));
  end
  wait_host_idle();
  check_backdoor();
endtask

// A commit that shortens T_REFI from the default to tREFI2 while refreshes are owed. The RAA
// counters climb at RAAIMT 1 with RFM off, and once RFM is on the long RFMs keep one requested
// nearly all the time. A pending RFM goes ahead of a pending refresh, so each rank postpones its
// refreshes to the limit. Both sets keep 4 x T_commit below their own tREFI (tRFM 1,500 nCK in
// the old set and 800 in the new). The commit is written just after a tick at which a rank owes
// POSTPONE or more. During the commit each rank may issue the command it
// showed, and otherwise urgent refreshes only. After the swap the traffic goes on for
// BOUND_AFTER_TICKS ticks of the new interval.
task automatic test_refresh_bound_commit();
  timing_t     slow = TIMING_DEFAULT;
  timing_t     timing = TIMING_DEFAULT;
  traffic_t    traffic = bound_default_traffic();
  commit_run_t run;
  logic [31:0] ctrl;
  longint      owed_at_write  [RANKS];
  int unsigned other_in_commit[RANKS];
  int unsigned refresh_in_commit[RANKS];
  int unsigned not_urgent = 0;
  int unsigned unjudged = 0;
  string       not_urgent_text = "";
  string       other_text = "";
  bit          reached = 0;
  longint unsigned tick_before;
  longint unsigned commit_window_end;

  slow.rfm = 12'(BOUND_SLOW_RFM);
  timing.refi = 16'(BOUND_REFI2);
  timing.rfm = 12'(BOUND_SHORT_RFM);
  watchdog_limit = BOUND_CLIMB_CYCLES + (BOUND_OWED_WAIT_TICKS + 4) * TIMING_DEFAULT.refi / NCK_PER_CYCLE +
                   (BOUND_AFTER_TICKS + 4) * BOUND_REFI2 / NCK_PER_CYCLE + 150_000;
  foreach (other_in_commit[r]) begin
    other_in_commit[r] = 0;
    refresh_in_commit[r] = 0;
  end

  start();
  bound_reset_counts();
  bound_monitor = 1;
  commit_timing(slow);
  reg_write(REG_RAA_CFG, (32'd1023 << 16) | 32'd1);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_RFM_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  make_hot_set(16, 4);
  program_shadow(timing);
  bound_stop = 0;
  fork
    bound_traffic(traffic);
    bound_poll_status();
    begin
      wait_cycles(BOUND_CLIMB_CYCLES);
      ctrl[CTRL_RFM_ENABLE] = 1'b1;
      reg_write(REG_CTRL, ctrl);
      for (int unsigned t = 0; t < BOUND_OWED_WAIT_TICKS && !reached; t++) begin
        bound_wait_tick();
        foreach (owed_at_write[r]) owed_at_write[r] = u_dram.owed_refreshes(r);
        reached = owed_at_write[0] >= ref_postpone || owed_at_write[1] >= ref_postpone;
      end
      tick_before = bound_tick_cycles[$];
      bound_in_commit = 1;
      commit_checked(timing, run, 100_000, 0);
      bound_in_commit = 0;
      $display("[%0d] bound: owed %0d and %0d at the write, commit %s", cycle, owed_at_write[0],
               owed_at_write[1], commit_run_text(run));
      begin
        int unsigned first = bound_ticks;
        while (bound_ticks < first + BOUND_AFTER_TICKS) bound_wait_tick();
      end
      bound_stop = 1;
    end
  join
  wait_quiet(100_000);
  bound_monitor = 0;

  // Commands certainly inside the commit: after the commands already chosen, and no later than
  // the start of the last read of COMMIT that returned 1
  commit_window_end = run.last_busy;
  foreach (bound_commit_events[i]) begin
    bound_event_t event_in = bound_commit_events[i];
    bit           near_tick = 0;
    if (event_in.cycle <= run.written + BOUND_CHOSEN_CYCLES || event_in.cycle > commit_window_end) continue;
    foreach (bound_tick_cycles[t])
      if (bound_tick_cycles[t] + BOUND_TICK_SLACK >= event_in.cycle &&
          bound_tick_cycles[t] <= event_in.cycle + BOUND_TICK_SLACK)
        near_tick = 1;
    if (event_in.cmd == CMD_REFAB || event_in.cmd == CMD_REFSB) begin
      refresh_in_commit[event_in.rank]++;
      if (near_tick) unjudged++;
      else if (event_in.owed_before < ref_postpone + 1) begin
        if (not_urgent == 0)
          not_urgent_text = $sformatf("%s of rank %0d in cycle %0d with %0d owed",
                                      event_in.cmd.name(), event_in.rank, event_in.cycle,
                                      event_in.owed_before);
        not_urgent++;
      end
    end else begin
      other_in_commit[event_in.rank]++;
      if (other_in_commit[event_in.rank] == 2)
        other_text = $sformatf("%s of rank %0d in cycle %0d", event_in.cmd.name(), event_in.rank,
                               event_in.cycle);
    end
  end

  $display(
      "RESULT refresh_bound_commit: POSTPONE %0d, tREFI %0d to %0d nCK, owed %0d and %0d at the write (tick %0d cycles before it), commit %s, in the commit %0d and %0d refreshes (%0d next to a tick, not judged) and %0d and %0d RFM or DRFM, most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads, %0d ticks, %0d and %0d ACT",
      ref_postpone, slow.refi, timing.refi, owed_at_write[0], owed_at_write[1],
      run.written - tick_before, commit_run_text(run), refresh_in_commit[0], refresh_in_commit[1],
      unjudged, other_in_commit[0], other_in_commit[1], bound_most[0], bound_most[1],
      bound_status_most[0], bound_status_most[1], bound_status_reads, bound_ticks, bound_acts[0],
      bound_acts[1]);

  if (!reached)
    fail($sformatf("no rank owed POSTPONE (%0d) at a tick within %0d ticks, so the stimulus missed its purpose",
                   ref_postpone, BOUND_OWED_WAIT_TICKS));
  if (run.late) fail($sformatf("COMMIT did not read 0 within T_commit: %s", commit_run_text(run)));
  if (run.done > tick_before + BOUND_REFI2 / NCK_PER_CYCLE)
    fail($sformatf("bench fault: the swap came %0d cycles after the last tick, so the owed count is not the latest reading",
                   run.done - tick_before));
  if (not_urgent != 0)
    fail($sformatf("%0d refreshes issued during the commit while not urgent, the first: %s", not_urgent,
                   not_urgent_text));
  if (other_text != "")
    fail($sformatf("more than one RFM or DRFM of a rank during the commit, the second: %s", other_text));
  bound_check_most("refresh_bound_commit");
  wait_host_idle();
  check_backdoor();
endtask
