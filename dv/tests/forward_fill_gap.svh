// A W beat coalesces into a slot while merge fills of other lines hold the write-queue RAM
// write port. With with_read set, a read of its line is tagged right after the beat and must
// return the new bytes, so its forward copy has to wait for the beat's RAM write. Without it,
// the slot's WR is free to be chosen around the beat and its data fetch must wait too.
task automatic test_forward_fill_gap(bit with_read = 1);
  line_t others[$];
  longint unsigned at;
  longint unsigned returns[$];
  int unsigned near_fill = 0;

  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 16; i++) begin
    others.push_back(make_line(i % 2, 16 + i, 13000 + i, i));
    write_line(8'h01, others[i], random_data());
  end
  wait_host_idle();

  // Read-data valids, to count beats that met a merge return
  fork
    forever begin
      @(posedge clk);
      if (phy_rd_valid) returns.push_back(cycle);
    end
  join_none

  for (int unsigned i = 0; i < 48; i++) begin
    int unsigned w_seen;
    line_t line = make_line(i % 2, i % 16, 13100 + i, 2 * i);
    int unsigned gap = with_read ? 24 + (i % 24) : 4 + i;

    // With the read, the first write to L stays queued in read mode, so the second one
    // coalesces. Without it, the gap also sweeps the second write across the first's WR.
    write_line(8'h10, line, random_data());
    wait_w_handshake(at);

    // Partial writes to other lines: their merge returns fill the write port later
    for (int unsigned n = 0; n < 6; n++)
    write_line(8'h18, others[(i + n) % others.size()], random_data(), random_strb());
    wait_cycles(gap);

    // The coalescing beat, and a read of L presented right after its handshake
    while (u_axi.w_queue.size() != 0 || u_axi.wvalid) @(posedge clk);
    w_seen = u_sb.w_count;
    write_line(8'h11, line, random_data(), (i % 3 == 0) ? STRB_FULL : random_strb());
    while (u_sb.w_count == w_seen) @(posedge clk);
    if (with_read) read_line(8'h20 + 8'(i % 4), line);
    at = u_sb.last_w_cycle;
    wait_quiet();
    if (!with_read) read_line(8'h30, line);
    foreach (returns[n]) if (returns[n] + 8 >= at && returns[n] <= at + 2) near_fill = 1 + near_fill;
    returns.delete();
  end
  wait_host_idle();
  check_backdoor();

  // Merge returns reach the write port a few cycles after their read-data valid
  $display("forward_fill_gap: %0d read-data valids within 8 cycles before to 2 after a coalescing beat",
           near_fill);
  if (near_fill == 0) fail("no merge return came near a coalescing beat, so the case was not reached");
endtask
