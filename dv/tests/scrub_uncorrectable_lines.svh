// One patrol pass over several uncorrectable lines, none of them written back

localparam int unsigned SCRUB_BAD_LINES = 8;

task automatic test_scrub_uncorrectable_lines();
  line_t       lines        [$];
  raw_t        corrupted    [$];
  int unsigned writes_before[$];
  data_t       repairs      [$];
  line_t       last = 0;
  int unsigned hits_before;
  int unsigned hits;
  int unsigned scrub_writes;
  int unsigned uncorr;
  record_t     records      [$];

  watchdog_limit = 300_000;
  start();

  // One line in every 16, so the patrol meets them one at a time
  for (int unsigned i = 0; i < SCRUB_BAD_LINES; i++) begin
    lines.push_back(line_t'(64 + 16 * i + rand_below(16)));
    write_line(8'h01, lines[i], random_data());
    if (lines[i] > last) last = lines[i];
  end
  wait_host_idle();

  // Three distinct devices in every line
  foreach (lines[i]) begin
    logic [DEVICES-1:0] devices = '0;
    while ($countones(devices) < 3) devices[rand_below(DEVICES)] = 1'b1;
    corrupt_line(lines[i], device_mask(devices));
    model.set_fault(lines[i], FAULT_UNCORRECTABLE);
    corrupted.push_back(peek_line(lines[i]));
    writes_before.push_back(u_mon.writes_of(lines[i]));
  end
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_interrupts();
  hits_before = u_dut.u_top_cover.count_scrub_uncorrectable;

  patrol_past(last, 4);

  hits = u_dut.u_top_cover.count_scrub_uncorrectable - hits_before;
  $display("RESULT scrub_uncorrectable_lines: c_scrub_uncorrectable %0d for %0d uncorrectable lines",
           hits, lines.size());
  if (hits != lines.size())
    fail($sformatf("c_scrub_uncorrectable reached %0d times for %0d uncorrectable lines", hits,
                   lines.size()));
  foreach (lines[i]) begin
    if (peek_line(lines[i]) != corrupted[i])
      fail($sformatf("uncorrectable line 0x%07h was changed by patrol scrub", lines[i]));
    if (u_mon.writes_of(lines[i]) != writes_before[i])
      fail($sformatf("a WR reached uncorrectable line 0x%07h during patrol scrub", lines[i]));
  end
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (scrub_writes != 0) fail($sformatf("CNT_SCRUB_WRITE %0d, expected 0", scrub_writes));
  if (uncorr != lines.size())
    fail($sformatf("CNT_UNCORR %0d, expected %0d", uncorr, lines.size()));
  expect_interrupt(IRQ_SCRUB_FAIL, "uncorrectable lines found by patrol scrub");
  expect_no_interrupt(IRQ_UNCORR_READ, "uncorrectable lines found by patrol scrub");
  pop_records(records);
  foreach (lines[i])
    if (count_records(records, EV_UNCORR_SCRUB, line_addr(lines[i])) != 1)
      fail($sformatf(
           "%0d UNCORR_SCRUB records for line 0x%07h",
           count_records(
               records, EV_UNCORR_SCRUB, line_addr(lines[i])
           ),
           lines[i]
           ));

  // Host reads are poisoned, then host writes repair every line
  foreach (lines[i]) read_line(8'h02, lines[i]);
  wait_host_idle();
  if (model.slverr_beats != lines.size())
    fail($sformatf("%0d SLVERR beats for %0d poisoned lines", model.slverr_beats, lines.size()));
  foreach (lines[i]) begin
    repairs.push_back(random_data());
    write_line(8'h03, lines[i], repairs[i]);
  end
  wait_host_idle();
  foreach (lines[i]) read_line(8'h04, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
