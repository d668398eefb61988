// Write drains while refreshes fall due, with the postponement limit at 1
task automatic test_refresh_during_drain();
  traffic_t traffic = default_traffic();
  int unsigned drains;
  int unsigned refab;
  longint unsigned begin_cycle;
  longint unsigned intervals;

  watchdog_limit = 400_000;
  start(0);
  set_refresh(1, 0, 1);
  init_phy();
  begin_cycle = cycle;

  make_hot_set(16, 4);
  traffic.operations = 3000;
  traffic.write_pct = 90;
  traffic.partial_pct = 10;
  traffic.hot_pct = 30;
  traffic.max_len = 4;
  traffic.backlog = 16;
  random_traffic(traffic);
  wait_host_idle(50_000);

  // The DRAM model checks the bound; here the counters must agree with the bus
  intervals = (cycle - begin_cycle) * NCK_PER_CYCLE / TIMING_DEFAULT.refi;
  reg_field(REG_CNT_DRAIN, 0, 16, drains);
  reg_field(REG_CNT_REFAB, 0, 16, refab);
  if (drains == 0) fail("no write drain started, so the stimulus missed its purpose");
  if (intervals < 4) fail($sformatf("only %0d refresh intervals elapsed", intervals));
  if (refab != u_dram.cnt_refab)
    fail($sformatf("CNT_REFAB %0d, DRAM model saw %0d REFab", refab, u_dram.cnt_refab));
  if (refab + RANKS * (ref_postpone + 1) < RANKS * intervals)
    fail($sformatf("%0d REFab in %0d refresh intervals of two ranks", refab, intervals));
  check_backdoor();
endtask
