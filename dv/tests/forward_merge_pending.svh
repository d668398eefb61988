// Partial write waiting for its merge, a read of the line, then a second write to it
task automatic test_forward_merge_pending();
  line_t lines[$];
  longint unsigned at;

  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 32; i++) begin
    lines.push_back(make_line(i % 2, i, 2000 + i, 3 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();

  foreach (lines[i]) begin
    int unsigned read_delay = i % 4;
    int unsigned write_delay = (i / 4) % 4 * 2;
    write_line(8'h10, lines[i], random_data(), 64'h0000_0000_FFFF_00FF);
    wait_w_handshake(at);
    wait_cycles(read_delay);
    read_line(8'h20 + 8'(i % 4), lines[i]);
    if (i % 3 == 0) read_line(8'h28, lines[i]);
    wait_cycles(write_delay);
    write_line(8'h30, lines[i], random_data(), (i % 2) ? STRB_FULL : 64'h00FF_FF00_0000_0F00);
    if (i % 8 == 7) wait_quiet();
  end
  wait_quiet();
  foreach (lines[i]) read_line(8'h40, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
