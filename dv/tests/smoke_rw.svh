// Single lines and short bursts on both ranks
task automatic test_smoke_rw();
  line_t lines[$];
  data_t data_list[$];
  strb_t strb_list[$];

  start();

  // Full lines
  for (int unsigned i = 0; i < 16; i++) begin
    lines.push_back(make_line(i % 2, i, 100 + i, 5 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_quiet();
  foreach (lines[i]) read_line(8'h02, lines[i]);
  wait_quiet();

  // Partial lines over known data
  foreach (lines[i]) write_line(8'h03, lines[i], random_data(), random_strb());
  foreach (lines[i]) read_line(8'h04, lines[i]);
  wait_quiet();

  // INCR burst written, WRAP burst read back
  for (int unsigned n = 0; n < 4; n++) begin
    data_list.push_back(random_data());
    strb_list.push_back(STRB_FULL);
  end
  u_axi.write(8'h05, line_addr(make_line(1, 7, 300, 8)), 8'd3, BURST_INCR, data_list, strb_list);
  wait_quiet();
  u_axi.read(8'h06, line_addr(make_line(1, 7, 300, 10)), 8'd3, BURST_WRAP);
  u_axi.read(8'h06, line_addr(make_line(1, 7, 300, 8)), 8'd7, BURST_INCR);
  wait_host_idle();
  check_backdoor();
endtask
