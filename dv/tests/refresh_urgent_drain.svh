// Refreshes fall due during write drains, at a postponement limit of 0

localparam int unsigned URGENT_DRAIN_HITS = 6;

task automatic test_refresh_urgent_drain();
  traffic_t        traffic = default_traffic();
  int unsigned     hits;
  int unsigned     drains;
  int unsigned     refab;
  longint unsigned begin_cycle;
  longint unsigned intervals;

  watchdog_limit = 600_000;
  start(0);

  // With POSTPONE 0 a refresh is urgent as soon as it is owed, so every tREFI
  // tick that falls in a drain raises the urgent level there
  set_refresh(1, 0, 0);
  init_phy();
  begin_cycle = cycle;

  make_hot_set(16, 4);
  traffic.operations = 4000;
  traffic.write_pct = 90;
  traffic.partial_pct = 10;
  traffic.hot_pct = 30;
  traffic.max_len = 4;
  traffic.backlog = 16;
  random_traffic(traffic);
  wait_host_idle(50_000);

  hits = u_dut.u_top_cover.count_refresh_urgent_in_drain;
  intervals = (cycle - begin_cycle) * NCK_PER_CYCLE / TIMING_DEFAULT.refi;
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  reg_field(REG_CNT_REFAB, 0, 16, refab);
  $display(
      "RESULT refresh_urgent_drain: c_refresh_urgent_in_drain %0d in %0d refresh intervals, %0d drains, %0d REFab",
      hits, intervals, drains, refab);
  if (hits < URGENT_DRAIN_HITS)
    fail($sformatf("c_refresh_urgent_in_drain reached %0d times, expected at least %0d", hits,
                   URGENT_DRAIN_HITS));
  if (refab != u_dram.cnt_refab)
    fail($sformatf("CNT_REFAB %0d, DRAM model saw %0d REFab", refab, u_dram.cnt_refab));
  if (refab + RANKS * (ref_postpone + 1) < RANKS * intervals)
    fail($sformatf("%0d REFab in %0d refresh intervals of two ranks", refab, intervals));
  check_backdoor();
endtask
