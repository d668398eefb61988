// Same-bank refresh at POSTPONE 0 under write-heavy traffic

// At POSTPONE 0 one owed refresh is the limit, so a rank must finish its round of four REFsb
// within one tREFI of the tick. We use a short tREFI and tRFCsb, with rows held open by hot
// lines and writes, so that closing one set after another would take longer than the interval.
// The short form at 480 nCK lies inside the condition of the interface specification (Refresh)
// as written, which comes to about 300 nCK at this set and does not count the row slot's one
// PRE per cycle for the 32 banks that close.
// The DRAM model checks the postponement bound at every tick, and the most owed it counted in
// any cycle is reported.
localparam int unsigned LIMIT_ONE_REFI = 800;
localparam int unsigned LIMIT_ONE_REFI_SHORT = 480;
localparam int unsigned LIMIT_ONE_RFC = 40;
localparam int unsigned LIMIT_ONE_RFCSB = 16;
localparam int unsigned LIMIT_ONE_MAINT = 40;
localparam int unsigned LIMIT_ONE_ROUNDS = 50;

task automatic test_refresh_limit_one_samebank(int unsigned refi_nck);
  traffic_t        traffic = default_traffic();
  timing_t         timing = TIMING_DEFAULT;
  longint unsigned begin_cycle;
  longint unsigned intervals;
  longint          most_owed[RANKS];
  int unsigned     refsb_before;
  int unsigned     acts_before;
  int unsigned     rounds;
  bit              done = 0;
  int unsigned     refi = refi_nck;

  watchdog_limit = 600_000;
  if ($value$plusargs("LIMIT_ONE_REFI=%d", refi))
    $display("refresh_limit_one_samebank: tREFI %0d nCK from the command line", refi);
  timing.refi = 16'(refi);
  timing.rfc = 12'(LIMIT_ONE_RFC);
  timing.rfcsb = 12'(LIMIT_ONE_RFCSB);
  timing.rfm = 12'(LIMIT_ONE_MAINT);
  timing.drfm = 12'(LIMIT_ONE_MAINT);
  foreach (most_owed[r]) most_owed[r] = 0;

  // REF_CFG and REF_SAME_BANK are written ahead of the commit, which must not meet a write to them
  start();
  set_refresh(1, 1, 0);
  commit_timing(timing);
  begin_cycle = cycle;
  refsb_before = u_dram.cnt_refsb;
  acts_before = u_dram.cnt_act;

  fork
    while (!done) begin
      @(posedge clk);
      for (int unsigned r = 0; r < RANKS; r++)
        if (u_dram.owed_refreshes(r) > most_owed[r]) most_owed[r] = u_dram.owed_refreshes(r);
    end
    begin
      make_hot_set(16, 8);
      traffic.operations = 3000;
      traffic.write_pct = 70;
      traffic.partial_pct = 10;
      traffic.hot_pct = 50;
      traffic.max_len = 4;
      traffic.backlog = 16;
      random_traffic(traffic);
      wait_host_idle(50_000);
      done = 1;
    end
  join

  intervals = (cycle - begin_cycle) * NCK_PER_CYCLE / refi;
  rounds = (u_dram.cnt_refsb - refsb_before) / (RANKS * BANKS_PER_GROUP);
  $display(
      "RESULT refresh_limit_one_samebank: %0d refresh intervals, %0d REFsb rounds per rank, %0d ACT, most owed by the DRAM model %0d and %0d, limit 1",
      intervals, rounds, u_dram.cnt_act - acts_before, most_owed[0], most_owed[RANKS-1]);
  if (rounds < LIMIT_ONE_ROUNDS || u_dram.cnt_act - acts_before < 1000)
    fail($sformatf("%0d REFsb rounds and %0d ACT, so the stimulus missed its purpose", rounds,
                   u_dram.cnt_act - acts_before));
  check_backdoor();
endtask
