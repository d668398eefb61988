// Slower shadow set committed under traffic, then the default set again
task automatic test_timing_commit();
  traffic_t traffic = default_traffic();
  timing_t  slow = TIMING_DEFAULT;
  bit       stop = 0;
  bit       busy_seen = 0;

  watchdog_limit = 300_000;
  start();
  make_hot_set(8, 8);
  u_axi.r_ready_pct = 80;
  u_axi.b_ready_pct = 80;

  slow.rcd = 8'd48;
  slow.rp = 8'd48;
  slow.ras = 8'd96;
  slow.rc = 8'd144;
  slow.rrd_s = 8'd10;
  slow.rrd_l = 8'd14;
  slow.ccd_s = 8'd10;
  slow.ccd_l = 8'd14;
  slow.faw = 8'd40;
  slow.wtr_s = 8'd8;
  slow.wtr_l = 8'd28;
  slow.rtp = 8'd20;
  slow.wr = 8'd80;
  slow.rtw = 8'd10;
  slow.rank_turn = 8'd3;
  slow.rfc = 12'd800;
  slow.rfcsb = 12'd360;

  // Shadow registers alone change nothing
  program_shadow(slow);
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(TIMING_DEFAULT, index), timing_mask(index),
               "active set before COMMIT");
    reg_expect(REG_T_BASE + index, timing_word(slow, index), timing_mask(index),
               "shadow set readback");
  end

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
      commit_timing(slow);
      busy_seen = commit_busy_seen;
      for (int unsigned i = 0; i < TIMING_REGS; i++) begin
        logic [11:0] index = 12'(4 * i);
        reg_expect(REG_A_BASE + index, timing_word(slow, index), timing_mask(index),
                   "active set after COMMIT");
      end
      wait_cycles(2500);
      stop = 1;
    end
  join

  // Back to the faster default set with the traffic paused, because a faster set may issue
  // in the cycles before the bench sees the switch, when the DRAM model still checks the old set
  wait_quiet();
  commit_timing(TIMING_DEFAULT);
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(TIMING_DEFAULT, index), timing_mask(index),
               "active set after the second COMMIT");
  end
  traffic.operations = 300;
  random_traffic(traffic);

  if (!busy_seen) fail("STATUS.COMMIT_BUSY never read 1 during a commit under traffic");
  wait_host_idle();
  check_backdoor();
endtask

// T_commit of the timing commit rule, in cycles, for one set
function automatic int unsigned commit_limit_of(timing_t timing);
  int unsigned write_close = int'(timing.cwl) + BURST_NCK + int'(timing.wr);
  int unsigned close = (int'(timing.ras) > write_close) ? int'(timing.ras) : write_close;
  int unsigned maintenance = timing.rfc;
  int unsigned payment = (timing.rfc > 4 * timing.rfcsb) ? timing.rfc : 4 * timing.rfcsb;
  if (timing.rfcsb > maintenance) maintenance = timing.rfcsb;
  if (timing.rfm > maintenance) maintenance = timing.rfm;
  if (timing.drfm > maintenance) maintenance = timing.drfm;
  return 83 + (close + timing.rp + 2 * maintenance + 2 * payment + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
endfunction

// The rule does not say which set's T_commit applies, so we take the longer of the two
function automatic int unsigned commit_limit(timing_t old_set, timing_t new_set);
  int unsigned limit_old = commit_limit_of(old_set);
  int unsigned limit_new = commit_limit_of(new_set);
  return (limit_old > limit_new) ? limit_old : limit_new;
endfunction

typedef struct {
  longint unsigned written;
  longint unsigned recovered;
  longint unsigned last_busy;
  longint unsigned done;
  int unsigned     limit;
  bit              late;
} commit_run_t;

// Commit with its end judged against T_commit. STATUS and COMMIT are read in turn, so the end of
// recovery (STATUS.RECOVERY 0 and no rank owing more than POSTPONE + 1) and the fall of COMMIT are
// both seen within a few cycles. Each time is taken at the edge that favours the controller: the
// end of recovery at the return of the read that shows it, and a COMMIT of 1 at the start of the
// read. T_commit counts from the later of the write and the end of recovery. Polling stops at
// give_up cycles after the write, and the run is then late.
task automatic commit_checked(timing_t timing, output commit_run_t run,
                              input longint unsigned give_up = 100_000, input bit program_set = 1);
  logic        [31:0] status;
  logic        [31:0] commit;
  longint unsigned    read_start;
  int unsigned        owed_limit = ref_postpone + 1;
  run = '{default: 0};
  run.limit = commit_limit(timing_active, timing);
  if (program_set) program_shadow(timing);
  u_dram.begin_timing_change(timing);
  reg_write(REG_COMMIT, 32'h1);
  run.written = cycle;
  $display("[%0d] COMMIT written, T_commit %0d cycles", cycle, run.limit);
  forever begin
    if (run.recovered == 0) begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_RECOVERY] && status[STATUS_OWED_R0+:4] <= owed_limit &&
          status[STATUS_OWED_R1+:4] <= owed_limit) begin
        run.recovered = cycle;
        $display("[%0d] STATUS 0x%08h: recovery is over", cycle, status);
      end
    end
    read_start = cycle;
    reg_read(REG_COMMIT, commit);
    if (!commit[0]) break;
    run.last_busy = read_start;
    if (read_start - run.written > give_up) break;
  end
  run.done = commit[0] ? 0 : cycle;
  if (run.recovered == 0) run.recovered = run.done;
  run.late = commit[0] ||
             run.last_busy > ((run.recovered > run.written) ? run.recovered : run.written) + run.limit;
  if (commit[0]) $display("[%0d] COMMIT still reads 1, polling stopped", cycle);
  else $display("[%0d] COMMIT reads 0", cycle);
  u_dram.end_timing_change();
  timing_active = timing;
endtask

function automatic string commit_run_text(commit_run_t run);
  longint unsigned from = (run.recovered > run.written) ? run.recovered : run.written;
  return $sformatf("written in cycle %0d, recovery over by %0d, COMMIT last read 1 at %0d (%0d cycles after %s), %s, T_commit %0d",
                   run.written, run.recovered, run.last_busy,
                   (run.last_busy > from) ? run.last_busy - from : 0,
                   (run.recovered > run.written) ? "the end of recovery" : "the write",
                   (run.done != 0) ? $sformatf("read 0 at %0d", run.done) : "never read 0",
                   run.limit);
endfunction
