// Long AR bursts followed at once by writes into their last lines
task automatic test_war_untagged_burst();
  line_t pages[$];

  watchdog_limit = 300_000;
  start();
  for (int unsigned p = 0; p < 8; p++) begin
    pages.push_back(make_line(p % 2, 3 * p, 6000 + p, 0));
    for (int unsigned col = 0; col < 64; col += 1)
    write_line(8'h01, pages[p] + line_t'(col), random_data());
  end
  wait_host_idle();

  for (int unsigned round = 0; round < 4; round++) begin
    // Bursts queue up in the table, then writes land on their last lines
    foreach (pages[p]) u_axi.read(8'h10 + 8'(p), line_addr(pages[p]), 8'd63);
    foreach (pages[p]) begin
      write_line(8'h20, pages[p] + line_t'(63), random_data());
      write_line(8'h21, pages[p] + line_t'(62), random_data(), random_strb());
      write_line(8'h22, pages[p] + line_t'(32 + round), random_data());
    end
    wait_quiet();
  end
  foreach (pages[p]) u_axi.read(8'h30, line_addr(pages[p]), 8'd63);
  wait_host_idle();
  check_backdoor();
endtask
