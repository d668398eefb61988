// Forwarded reads, merge fills and W beats in the cycles of read returns
task automatic test_ram_port_conflict();
  line_t cold     [$];
  line_t warm     [$];
  bit    stop = 0;

  watchdog_limit = 300_000;
  start();
  preload_lines(cold, 128);
  for (int unsigned i = 0; i < 16; i++) warm.push_back(make_line(i % 2, i, 7000, i));

  fork
    // Reads from the DRAM keep the return path busy
    begin
      for (int unsigned n = 0; n < 2000; n++) begin
        while (u_axi.ar_backlog() > 6) @(posedge clk);
        read_line(8'(rand_below(16)), cold[rand_below(cold.size())]);
      end
      stop = 1;
    end
    // Write then read the same line so that the read forwards
    begin
      while (!stop) begin
        line_t line = warm[rand_below(warm.size())];
        while (u_axi.aw_backlog() > 2) @(posedge clk);
        write_line(8'h40 + 8'(rand_below(4)), line, random_data(), rand_pct(70
                   ) ? STRB_FULL : random_strb());
        wait_cycles(rand_below(3));
        read_line(8'h50 + 8'(rand_below(4)), line);
        if (rand_pct(30)) begin
          // Partial write to a cold line needs a merge fill
          write_line(8'h60, cold[rand_below(cold.size())], random_data(), random_strb());
        end
        wait_cycles(rand_below(6));
      end
    end
  join
  wait_quiet();
  foreach (warm[i]) read_line(8'h70, warm[i]);
  wait_host_idle();
  check_backdoor();
endtask
