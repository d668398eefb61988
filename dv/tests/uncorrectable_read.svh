// Three devices of a line corrupted: SLVERR, record, irq and no write-back
task automatic test_uncorrectable_read();
  line_t       lines        [$];
  record_t     records      [$];
  int unsigned writes_before[$];
  int unsigned uncorr;
  int unsigned corrected;

  start();
  for (int unsigned i = 0; i < 4; i++) begin
    lines.push_back(make_line(i % 2, 4 * i + 1, 1000 + 17 * i, 9 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();

  // Devices 0 to 9 are spread over the four lines, three each
  foreach (lines[i]) begin
    dram_loc_t loc = line_to_loc(lines[i]);
    logic [DEVICES-1:0] devices = 10'b0000000111 << (2 * i);
    if (u_mon.writes_of(lines[i]) == 0) fail("the line never reached the DRAM");
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, device_mask(devices));
    model.set_fault(lines[i], FAULT_UNCORRECTABLE);
    writes_before.push_back(u_mon.writes_of(lines[i]));
  end

  foreach (lines[i]) read_line(8'h02 + 8'(i), lines[i]);
  wait_quiet();
  foreach (lines[i]) read_line(8'h02, lines[i]);
  wait_host_idle();
  wait_cycles(200);

  foreach (lines[i])
    if (u_mon.writes_of(lines[i]) != writes_before[i])
      fail($sformatf("line 0x%07h was written back after an uncorrectable read", lines[i]));
  if (model.slverr_beats != 2 * lines.size())
    fail($sformatf(
         "%0d SLVERR beats for %0d uncorrectable reads", model.slverr_beats, 2 * lines.size()));
  expect_interrupt(IRQ_UNCORR_READ, "uncorrectable read");
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  reg_field(REG_CNT_CORRECTED, 0, 16, corrected);
  if (uncorr != 2 * lines.size())
    fail($sformatf("CNT_UNCORR %0d after %0d uncorrectable reads", uncorr, 2 * lines.size()));
  if (corrected != 0) fail($sformatf("CNT_CORRECTED %0d with no correctable line", corrected));

  pop_records(records);
  foreach (lines[i]) begin
    dram_loc_t loc = line_to_loc(lines[i]);
    if (count_records(records, EV_UNCORR_READ, line_addr(lines[i])) != 2)
      fail($sformatf(
           "%0d UNCORR_READ records for line 0x%07h, expected 2",
           count_records(
               records, EV_UNCORR_READ, line_addr(lines[i])
           ),
           lines[i]
           ));
    foreach (records[r])
    if (records[r].addr == line_addr(lines[i]) && records[r].rank != loc.rank)
      fail($sformatf("record for line 0x%07h names rank %0d", lines[i], records[r].rank));
  end
  if (records.size() != 2 * lines.size())
    fail($sformatf("%0d records, expected %0d", records.size(), 2 * lines.size()));

  // A full write repairs the line
  clear_interrupts();
  foreach (lines[i]) write_line(8'h03, lines[i], random_data());
  foreach (lines[i]) read_line(8'h04, lines[i]);
  wait_host_idle();
  foreach (lines[i]) read_line(8'h05, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
