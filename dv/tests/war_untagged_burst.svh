// Long AR bursts followed at once by writes into their last lines. Reads are ordered when
// they get their tag, so the writes must be accepted without waiting for the splitter.
localparam int unsigned WAR_W_LIMIT = 200;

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
    longint unsigned begin_cycle;
    int unsigned w_before;

    // Bursts queue up, then writes land on their last lines
    foreach (pages[p]) u_axi.read(8'h10 + 8'(p), line_addr(pages[p]), 8'd63);
    wait_cycles(4);
    w_before = u_sb.w_count;
    begin_cycle = cycle;
    foreach (pages[p]) begin
      write_line(8'h20, pages[p] + line_t'(63), random_data());
      write_line(8'h21, pages[p] + line_t'(62), random_data(), random_strb());
      write_line(8'h22, pages[p] + line_t'(32 + round), random_data());
    end
    while (u_sb.w_count - w_before < 3 * pages.size() && cycle - begin_cycle < 4 * WAR_W_LIMIT)
      @(posedge clk);
    $display("war_untagged_burst: round %0d, %0d W beats accepted in %0d cycles", round,
             u_sb.w_count - w_before, cycle - begin_cycle);
    if (cycle - begin_cycle > WAR_W_LIMIT)
      fail($sformatf(
           "%0d W beats into untagged read bursts took %0d cycles, limit %0d",
           3 * pages.size(),
           cycle - begin_cycle,
           WAR_W_LIMIT
           ));
    wait_quiet();
  end
  foreach (pages[p]) u_axi.read(8'h30, line_addr(pages[p]), 8'd63);
  wait_host_idle();
  check_backdoor();
endtask
