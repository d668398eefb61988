// Random reads and writes over a hot set, with backpressure
task automatic test_random_rw();
  traffic_t traffic = default_traffic();

  watchdog_limit = 400_000;
  start();
  make_hot_set(6, 12);
  u_axi.ar_valid_pct = 80;
  u_axi.aw_valid_pct = 80;
  u_axi.w_valid_pct = 85;
  u_axi.r_ready_pct = 70;
  u_axi.b_ready_pct = 70;
  traffic.operations = 1500;
  traffic.ids = 24;
  random_traffic(traffic);
  wait_quiet();

  // Read back every hot line
  foreach (hot_lines[i]) read_line(8'h77, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
endtask

// Eight lines of one row under many IDs, half the writes partial
task automatic test_random_hot();
  traffic_t traffic = default_traffic();

  watchdog_limit = 400_000;
  start();
  make_hot_set(1, 8);
  u_axi.r_ready_pct = 60;
  u_axi.b_ready_pct = 60;
  traffic.operations = 1500;
  traffic.partial_pct = 50;
  traffic.wrap_pct = 20;
  traffic.hot_pct = 90;
  traffic.max_len = 4;
  traffic.ids = 32;
  traffic.backlog = 8;
  random_traffic(traffic);
  wait_quiet();
  foreach (hot_lines[i]) read_line(8'h77, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
