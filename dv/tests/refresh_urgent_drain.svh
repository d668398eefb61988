// Refreshes fall due during write drains, at a postponement limit of 0

localparam int unsigned URGENT_DRAIN_HITS = 6;
localparam int unsigned URGENT_DRAIN_REFI = 4680;
localparam int unsigned URGENT_DRAIN_OPERATIONS = 6000;
localparam int unsigned URGENT_DRAIN_HOT_PCT = 30;

task automatic test_refresh_urgent_drain();
  traffic_t        traffic = default_traffic();
  timing_t         timing = TIMING_DEFAULT;
  int unsigned     refi = URGENT_DRAIN_REFI;
  int unsigned     hits;
  int unsigned     drains;
  int unsigned     refab;
  longint unsigned begin_cycle;
  longint unsigned intervals;

  traffic.operations = URGENT_DRAIN_OPERATIONS;
  traffic.hot_pct = URGENT_DRAIN_HOT_PCT;
  void'($value$plusargs("URGENT_DRAIN_REFI=%d", refi));
  void'($value$plusargs("URGENT_DRAIN_OPERATIONS=%d", traffic.operations));
  void'($value$plusargs("URGENT_DRAIN_HOT_PCT=%d", traffic.hot_pct));
  watchdog_limit = 600_000;
  start(0);

  // With POSTPONE 0 a refresh is urgent as soon as it is owed, so every tREFI
  // tick that falls in a drain raises the urgent level there. A shorter tREFI puts more ticks
  // into the run, and the postponement limit takes MAINT_HIT 1 at tREFI2.
  timing.refi = 16'(refi);
  limit_fit_hits(timing, 0, 0, "refresh_urgent_drain");
  set_refresh(1, 0, 0);
  init_phy();

  // The first interval after the swap is left out of the count below, because the tick that
  // follows a swap is not placed by the rules
  if (refi != TIMING_DEFAULT.refi) commit_timing(timing);
  begin_cycle = cycle;

  make_hot_set(16, 4);
  traffic.write_pct = 90;
  traffic.partial_pct = 10;
  traffic.max_len = 4;
  traffic.backlog = 16;
  random_traffic(traffic);
  wait_host_idle(50_000);

  hits = u_dut.u_top_cover.count_refresh_urgent_in_drain;
  intervals = (cycle - begin_cycle) * NCK_PER_CYCLE / refi;
  if (refi != TIMING_DEFAULT.refi && intervals > 0) intervals--;
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  reg_field(REG_CNT_REFAB, 0, 16, refab);
  $display(
      "RESULT refresh_urgent_drain: c_refresh_urgent_in_drain %0d in %0d refresh intervals of %0d nCK, %0d drains, %0d REFab, %0d operations, %0d cycles",
      hits, intervals, refi, drains, refab, traffic.operations, cycle - begin_cycle);
  if (hits < URGENT_DRAIN_HITS)
    fail($sformatf("c_refresh_urgent_in_drain reached %0d times, expected at least %0d", hits,
                   URGENT_DRAIN_HITS));
  if (refab != u_dram.cnt_refab)
    fail($sformatf("CNT_REFAB %0d, DRAM model saw %0d REFab", refab, u_dram.cnt_refab));
  if (refab + RANKS * (ref_postpone + 1) < RANKS * intervals)
    fail($sformatf("%0d REFab in %0d refresh intervals of two ranks", refab, intervals));
  check_backdoor();
endtask
