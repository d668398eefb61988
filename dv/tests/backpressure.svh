// Long R and B stalls with deep request queues
task automatic test_backpressure();
  traffic_t traffic = default_traffic();
  bit done = 0;

  watchdog_limit = 400_000;
  start();
  make_hot_set(4, 16);
  traffic.operations = 1000;
  traffic.backlog = 24;
  traffic.ids = 32;

  fork
    begin
      random_traffic(traffic);
      wait_quiet(300_000);
      done = 1;
    end
    begin
      while (!done) begin
        u_axi.r_ready_pct = (rand_below(3) == 0) ? 0 : 5 + rand_below(40);
        u_axi.b_ready_pct = (rand_below(3) == 0) ? 0 : 5 + rand_below(40);
        wait_cycles(100 + rand_below(600));
      end
      u_axi.r_ready_pct = 100;
      u_axi.b_ready_pct = 100;
    end
  join

  u_axi.r_ready_pct = 30;
  u_axi.b_ready_pct = 30;
  foreach (hot_lines[i]) read_line(8'h55, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
