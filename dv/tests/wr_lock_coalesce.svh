// Writes to lines whose WR is being issued
task automatic test_wr_lock_coalesce();
  line_t lines[$];
  line_t others[$];
  int unsigned writes_total = 0;

  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 8; i++) lines.push_back(make_line(i % 2, i / 2, 4000, 10 + i));

  // Partial writes to other lines keep merge fills on the write-queue RAM port, which delays
  // W beats to the lines under test behind their compare
  for (int unsigned i = 0; i < 8; i++) others.push_back(make_line(i % 2, 8 + i, 4100, 20 + i));
  foreach (others[i]) write_line(8'h01, others[i], random_data());
  wait_host_idle();

  for (int unsigned n = 0; n < 1200; n++) begin
    line_t line = lines[rand_below(lines.size())];
    throttle(2);
    if (rand_pct(15)) read_line(8'h20 + 8'(rand_below(4)), line);
    else
      write_line(8'h10 + 8'(rand_below(4)), line, random_data(), rand_pct(50
                 ) ? STRB_FULL : random_strb());
    if (rand_pct(40))
      write_line(8'h18 + 8'(rand_below(4)), others[rand_below(others.size())], random_data(),
                 random_strb());
    wait_cycles(rand_below(14));
  end
  wait_quiet();
  foreach (lines[i]) read_line(8'h30, lines[i]);
  wait_host_idle();
  check_backdoor();

  foreach (lines[i]) writes_total += u_mon.writes_of(lines[i]);
  if (writes_total < 4 * lines.size())
    fail($sformatf(
         "only %0d WR commands to %0d lines, so few writes met an issuing WR",
         writes_total,
         lines.size()
         ));
endtask
