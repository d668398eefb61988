// Exclusive accesses are served as normal accesses with OKAY
task automatic test_exclusive();
  traffic_t traffic = default_traffic();

  start();
  make_hot_set(2, 16);
  traffic.operations = 400;
  traffic.lock_pct   = 100;
  traffic.wrap_pct   = 0;
  random_traffic(traffic);
  traffic.lock_pct = 50;
  random_traffic(traffic);
  foreach (hot_lines[i])
    u_axi.read(8'h40, line_addr(hot_lines[i]), 8'd0, BURST_INCR, SIZE_LINE, 1'b1);
  wait_host_idle();
  check_backdoor();
endtask
