// Merge read made uncorrectable, with and without the strobes becoming full
task automatic test_merge_uncorr(bit full);
  line_t           lines   [$];
  longint unsigned w1_cycle[$];
  longint unsigned w2_cycle[$];
  record_t         records [$];
  longint unsigned at;

  watchdog_limit = 300_000;
  start();
  for (int unsigned i = 0; i < 6; i++) begin
    lines.push_back(make_line(i % 2, 5 * i + 2, 3000 + 11 * i, 7 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
  foreach (lines[i]) begin
    dram_loc_t loc = line_to_loc(lines[i]);
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, device_mask(
                           10'b0000001011 << (i % 7)));
    model.set_fault(lines[i], FAULT_UNCORRECTABLE);
  end

  foreach (lines[i]) begin
    write_line(8'h10 + 8'(i), lines[i], random_data(), 64'h0000_0000_FFFF_FFFF);
    wait_w_handshake(at);
    w1_cycle.push_back(at);
    read_line(8'h20 + 8'(i), lines[i]);
    wait_cycles(i % 3);
    write_line(8'h30 + 8'(i), lines[i], random_data(), full ? STRB_FULL : 64'h0000_FFFF_0000_0000);
    wait_w_handshake(at);
    w2_cycle.push_back(at);
    wait_quiet();
  end
  wait_host_idle();

  // A full write that arrived before the merge data cannot lose the first write
  if (full) begin
    foreach (lines[i]) begin
      longint unsigned merge_rd = u_mon.first_rd_after(lines[i], w1_cycle[i]);
      if ((merge_rd == 0 || w2_cycle[i] < merge_rd + rd_latency) &&
          model.last_bresp[8'h10+8'(i)] != RESP_OKAY)
        fail($sformatf(
             {
               "line 0x%07h: the first write got BRESP %0d although a full write ",
               "coalesced before its merge data returned"
             },
             lines[i],
             model.last_bresp[8'h10+8'(i)]
             ));
    end
  end else begin
    expect_interrupt(IRQ_MERGE_FAIL, "uncorrectable merge");
    pop_records(records);
    foreach (lines[i])
    if (count_records(records, EV_UNCORR_MERGE, line_addr(lines[i])) == 0)
      fail($sformatf("no UNCORR_MERGE record for line 0x%07h", lines[i]));
  end

  foreach (lines[i]) read_line(8'h40, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
