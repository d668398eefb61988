// Scenarios from the ordering models, each swept over the timing offsets that matter
localparam strb_t HALF_A = 64'h0000_0000_FFFF_FFFF;
localparam strb_t HALF_B = 64'hFFFF_FFFF_0000_0000;

// Full write to L, a two-line read ending at L, then a partial write to B before the copy
task automatic test_forward_write_hold();
  longint unsigned at;
  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 24; i++) begin
    line_t line = make_line(i % 2, i, 8000 + i, 1 + 2 * i);
    write_line(8'h01, line - 1, random_data());
    write_line(8'h01, line, random_data());
    wait_quiet();
    write_line(8'h10, line, random_data());
    wait_w_handshake(at);
    wait_cycles(i % 4);
    u_axi.read(8'h20, line_addr(line - 1), 8'd1);
    wait_cycles(i / 4);
    write_line(8'h30, line, random_data(), HALF_B);
    wait_quiet();
    read_line(8'h40, line);
  end
  wait_host_idle();
  check_backdoor();
endtask

// Partial write to A, its WR chosen, and a read of L forwarding while returns and WR
// fetches hold off the copy
task automatic test_forward_during_wr_issue();
  line_t cold[$];
  longint unsigned at;
  watchdog_limit = 300_000;
  start();
  preload_lines(cold, 64);
  for (int unsigned i = 0; i < 40; i++) begin
    line_t line = make_line(i % 2, 3 + i % 20, 9000 + i, 5);
    for (int unsigned n = 0; n < 6; n++) read_line(8'(n), cold[rand_below(cold.size())]);
    write_line(8'h50, cold[rand_below(cold.size())], random_data());
    write_line(8'h10, line, random_data(), HALF_A);
    wait_w_handshake(at);
    wait_cycles(8 + i);
    read_line(8'h20, line);
    wait_quiet();
  end
  wait_host_idle();
  check_backdoor();
endtask

// A write to L, then a two-line read ending at L, swept across the write's WR broadcast
task automatic test_forward_slot_freed();
  longint unsigned at;
  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 48; i++) begin
    line_t line = make_line(i % 2, i % 32, 9500 + i, 2 + i);
    write_line(8'h10, line, random_data(), (i % 3 == 0) ? HALF_A : STRB_FULL);
    wait_w_handshake(at);
    wait_cycles(i);
    u_axi.read(8'h20, line_addr(line - 1), 8'd1);
    wait_quiet();
  end
  wait_host_idle();
  check_backdoor();
endtask

// Partial write to B, a read of L, then L made uncorrectable before the merge read
task automatic test_merge_uncorr_forward();
  line_t lines[$];
  longint unsigned at;
  record_t records[$];
  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 6; i++) begin
    lines.push_back(make_line(i % 2, 7 * i + 1, 10000 + i, 3 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
  foreach (lines[i]) begin
    dram_loc_t   loc = line_to_loc(lines[i]);
    int unsigned reads_before = u_mon.reads_of(lines[i]);
    write_line(8'h10 + 8'(i), lines[i], random_data(), HALF_B);
    wait_w_handshake(at);
    read_line(8'h20 + 8'(i), lines[i]);
    wait_ar_handshake(at);
    if (u_mon.reads_of(lines[i]) != reads_before)
      fail("the merge read issued before the fault could be injected");
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, device_mask(10'b0001010100));
    model.doom_partial_writes(lines[i]);
    wait_quiet();
  end
  wait_host_idle();
  expect_interrupt(IRQ_MERGE_FAIL, "uncorrectable merge under a waiting read");
  pop_records(records);
  foreach (lines[i]) read_line(8'h40, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask

// Patrol scrub racing host writes and two-line reads near the patrol line
task automatic test_scrub_race(bit untagged_burst);
  logic        [31:0] ctrl;
  int unsigned        patrol;
  int unsigned        scrub_writes;
  line_t              touched      [$];
  watchdog_limit = 300_000;
  start(0);
  reg_write(REG_PATROL_INTERVAL, 32'd24);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_PATROL_ENABLE] = 1'b1;
  reg_write(REG_CTRL, ctrl);
  init_phy();

  for (int unsigned i = 0; i < 120; i++) begin
    line_t line;
    reg_field(REG_PATROL_LINE, 0, 29, patrol);
    line = line_t'(patrol + 1 + rand_below(3));
    touched.push_back(line);
    if (untagged_burst) begin
      if (line != 0) u_axi.read(8'h20, line_addr(line - 1), 8'd1);
      write_line(8'h10, line, random_data());
    end else begin
      write_line(8'h10, line, random_data(), rand_pct(50) ? HALF_B : random_strb());
      wait_cycles(rand_below(20));
      read_line(8'h20, line);
    end
    wait_cycles(rand_below(30));
  end
  wait_quiet();
  foreach (touched[i]) read_line(8'h30, touched[i]);

  // HOST_IDLE stays low while patrol scrub runs
  wait_quiet();
  wait_cycles(200);
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  $display("scrub_race: patrol at line %0d, %0d scrub write-backs", patrol, scrub_writes);
  if (patrol == 0) fail("PATROL_LINE never advanced with patrol scrub enabled");

  // Patrol off before the backdoor check, so that no scrub is in flight
  ctrl[CTRL_PATROL_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  wait_host_idle();
  check_backdoor();
endtask

// A read of L tagged around the cycle a partial write to A takes a slot, then a write to B
// that coalesces before the read's RD. The slot's WR must wait for that RD. At the ports
// only the read window can be checked, so the test sweeps the offsets and checks data.
task automatic test_war_coalesce_same_cycle();
  line_t cold[$];
  watchdog_limit = 300_000;
  start();
  preload_lines(cold, 32);
  for (int unsigned i = 0; i < 60; i++) begin
    line_t line = make_line(i % 2, 5 + i % 24, 14000 + i, 7 + i);
    int unsigned offset = i % 5;

    // Reads to other lines keep the RD of L waiting in its bank queue
    for (int unsigned n = 0; n < 4; n++) read_line(8'(n), cold[rand_below(cold.size())]);
    if (offset < 2) begin
      read_line(8'h20, line);
      wait_cycles(offset);
      write_line(8'h10, line, random_data(), HALF_A);
    end else begin
      write_line(8'h10, line, random_data(), HALF_A);
      wait_cycles(offset - 2);
      read_line(8'h20, line);
    end
    wait_cycles(1 + i % 3);
    write_line(8'h11, line, random_data(), HALF_B);
    wait_quiet();
  end
  wait_host_idle();
  check_backdoor();
endtask
