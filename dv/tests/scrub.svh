// Patrol and demand scrub: write-back of corrected lines, none for uncorrectable ones

task automatic set_ctrl_bit(int unsigned index, bit value);
  logic [31:0] ctrl;
  reg_read(REG_CTRL, ctrl);
  ctrl[index] = value;
  reg_write(REG_CTRL, ctrl);
endtask

function automatic raw_t peek_line(line_t line);
  dram_loc_t loc = line_to_loc(line);
  return u_dram.peek(loc.rank, loc.bank, loc.row, loc.col);
endfunction

function automatic void corrupt_line(line_t line, raw_t mask);
  dram_loc_t loc = line_to_loc(line);
  u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, mask);
endfunction

// Run the patrol from line 0 until it has passed a line, then stop it and let the host drain
task automatic patrol_past(line_t line, int unsigned interval);
  int unsigned     patrol = 0;
  longint unsigned begin_cycle = cycle;
  reg_write(REG_PATROL_INTERVAL, interval);
  set_ctrl_bit(CTRL_PATROL_ENABLE, 1);
  while (patrol <= line + 8 && !verdict_given) begin
    wait_cycles(50);
    reg_field(REG_PATROL_LINE, 0, 29, patrol);
    if (cycle - begin_cycle > 100_000)
      fail($sformatf(
           "PATROL_LINE reads %0d after %0d cycles, line %0d not reached",
           patrol,
           cycle - begin_cycle,
           line
           ));
  end

  // HOST_IDLE stays low while the patrol runs
  set_ctrl_bit(CTRL_PATROL_ENABLE, 0);
  $display("[%0d] patrol stopped at line %0d", cycle, patrol);
  wait_host_idle();
  wait_cycles(200);
endtask

// The encoding of a line's data, taken from a second line holding the same data
task automatic clean_encoding(data_t data, output raw_t raw);
  line_t copy = line_t'(rand32()) | (line_t'(1) << 27);
  write_line(8'h0E, copy, data);
  wait_host_idle();
  raw = peek_line(copy);
endtask

task automatic test_scrub_patrol_repair();
  line_t       line = line_t'(64 + rand_below(128));
  data_t       data = random_data();
  int unsigned device = rand_below(DEVICES);
  raw_t        clean;
  raw_t        expected;
  raw_t        repaired;
  int unsigned writes_before;
  int unsigned scrub_writes;
  record_t     records                              [$];

  watchdog_limit = 200_000;
  start();
  write_line(8'h01, line, data);
  wait_host_idle();
  clean = peek_line(line);
  clean_encoding(data, expected);
  if (clean != expected) fail("two lines with the same data hold different raw words");
  corrupt_line(line, device_mask(10'd1 << device));
  if (peek_line(line) == clean) fail("corrupt_symbols left the line unchanged");
  writes_before = u_mon.writes_of(line);
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_interrupts();

  patrol_past(line, 4);

  repaired = peek_line(line);
  if (repaired != expected)
    fail($sformatf(
         "line 0x%07h with device %0d corrupted is not back to its clean encoding", line, device));
  if (u_mon.writes_of(line) != writes_before + 1)
    fail($sformatf("%0d WR to the scrubbed line, expected 1", u_mon.writes_of(line) - writes_before
         ));
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  if (scrub_writes != 1) fail($sformatf("CNT_SCRUB_WRITE %0d, expected 1", scrub_writes));
  expect_interrupt(IRQ_CORRECTED, "patrol scrub correction");
  pop_records(records);
  if (count_records(records, EV_CORRECTED, line_addr(line)) != 1)
    fail($sformatf(
         "%0d CORRECTED records for the scrubbed line",
         count_records(
             records, EV_CORRECTED, line_addr(line)
         )
         ));
  foreach (records[i])
    if (records[i].kind == EV_CORRECTED && records[i].dev_mask != (10'd1 << device))
      fail($sformatf(
           "CORRECTED record mask 0x%03h, expected 0x%03h", records[i].dev_mask, 10'd1 << device));

  read_line(8'h02, line);
  wait_host_idle();
  check_backdoor();
endtask

task automatic test_scrub_uncorrectable_no_writeback();
  line_t                     line = line_t'(64 + rand_below(128));
  logic        [DEVICES-1:0] devices;
  raw_t                      corrupted;
  raw_t                      expected;
  data_t                     data = random_data();
  int unsigned               writes_before;
  int unsigned               scrub_writes;
  int unsigned               uncorr;
  record_t                   records                              [$];

  watchdog_limit = 200_000;
  start();
  write_line(8'h01, line, random_data());
  wait_host_idle();

  // Three distinct devices
  devices = '0;
  while ($countones(devices) < 3) devices[rand_below(DEVICES)] = 1'b1;
  corrupt_line(line, device_mask(devices));
  model.set_fault(line, FAULT_UNCORRECTABLE);
  corrupted = peek_line(line);
  writes_before = u_mon.writes_of(line);
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_interrupts();

  patrol_past(line, 4);

  if (peek_line(line) != corrupted) fail("the uncorrectable line was changed by patrol scrub");
  if (u_mon.writes_of(line) != writes_before)
    fail("a WR reached the uncorrectable line during patrol scrub");
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (scrub_writes != 0) fail($sformatf("CNT_SCRUB_WRITE %0d, expected 0", scrub_writes));
  if (uncorr != 1) fail($sformatf("CNT_UNCORR %0d, expected 1", uncorr));
  expect_interrupt(IRQ_SCRUB_FAIL, "uncorrectable line found by patrol scrub");
  expect_no_interrupt(IRQ_UNCORR_READ, "uncorrectable line found by patrol scrub");
  pop_records(records);
  if (count_records(records, EV_UNCORR_SCRUB, line_addr(line)) != 1)
    fail($sformatf(
         "%0d UNCORR_SCRUB records for the line",
         count_records(
             records, EV_UNCORR_SCRUB, line_addr(line)
         )
         ));
  if (records.size() != 1)
    fail($sformatf("%0d records, expected one UNCORR_SCRUB", records.size()));
  foreach (records[i])
    if (records[i].rank != line_to_loc(line).rank)
      fail($sformatf("UNCORR_SCRUB record names rank %0d", records[i].rank));

  // A host write repairs the line
  write_line(8'h02, line, data);
  wait_host_idle();
  read_line(8'h03, line);
  wait_host_idle();
  clean_encoding(data, expected);
  if (peek_line(line) != expected) fail("the rewritten line does not hold a clean encoding");
  check_backdoor();
endtask

task automatic test_demand_scrub();
  line_t       lines        [$];
  raw_t        clean        [$];
  int unsigned writes_before[$];
  int unsigned scrub_writes;
  int unsigned corrected;
  int unsigned drops;
  record_t     records      [$];
  raw_t        corrupted;

  watchdog_limit = 200_000;
  start();
  for (int unsigned i = 0; i < 6; i++) begin
    lines.push_back(make_line(i % 2, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128)
                    ));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
  foreach (lines[i]) begin
    clean.push_back(peek_line(lines[i]));
    corrupt_line(lines[i], device_mask(10'd1 << rand_below(DEVICES)));
    writes_before.push_back(u_mon.writes_of(lines[i]));
  end
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_interrupts();

  // Every corrected read queues its line, and the queue holds all six
  foreach (lines[i]) read_line(8'h10 + 8'(i), lines[i]);
  wait_host_idle();
  wait_cycles(500);
  foreach (lines[i]) begin
    if (peek_line(lines[i]) != clean[i])
      fail($sformatf(
           "line 0x%07h is not back to its clean encoding after a corrected read", lines[i]));
    if (u_mon.writes_of(lines[i]) != writes_before[i] + 1)
      fail($sformatf(
           "%0d WR to line 0x%07h after its corrected read, expected 1",
           u_mon.writes_of(
               lines[i]
           ) - writes_before[i],
           lines[i]
           ));
  end
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  reg_field(REG_CNT_CORRECTED, 0, 16, corrected);
  reg_field(REG_CNT_DEMAND_DROP, 0, 16, drops);
  if (scrub_writes != lines.size())
    fail($sformatf("CNT_SCRUB_WRITE %0d after %0d corrected reads", scrub_writes, lines.size()));
  if (drops != 0) fail($sformatf("CNT_DEMAND_DROP %0d with room in the queue", drops));

  // The AXI read and the scrub read each correct the line
  if (corrected != 2 * lines.size())
    fail($sformatf("CNT_CORRECTED %0d, expected %0d", corrected, 2 * lines.size()));
  pop_records(records);
  foreach (lines[i])
    if (count_records(records, EV_CORRECTED, line_addr(lines[i])) != 2)
      fail($sformatf(
           "%0d CORRECTED records for line 0x%07h, expected 2",
           count_records(
               records, EV_CORRECTED, line_addr(lines[i])
           ),
           lines[i]
           ));

  // Clean reads queue nothing
  foreach (lines[i]) read_line(8'h20, lines[i]);
  wait_host_idle();
  wait_cycles(300);
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  if (scrub_writes != lines.size())
    fail($sformatf("CNT_SCRUB_WRITE %0d after clean reads, expected %0d", scrub_writes, lines.size()
         ));

  // With DEMAND_ENABLE clear a corrected read leaves the line as it is
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  corrupt_line(lines[0], device_mask(10'd1 << rand_below(DEVICES)));
  corrupted = peek_line(lines[0]);
  read_line(8'h30, lines[0]);
  wait_host_idle();
  wait_cycles(300);
  if (peek_line(lines[0]) != corrupted) fail("a line was scrubbed with DEMAND_ENABLE clear");
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  if (scrub_writes != lines.size())
    fail($sformatf(
         "CNT_SCRUB_WRITE %0d with DEMAND_ENABLE clear, expected %0d", scrub_writes, lines.size()));
  model.set_fault(lines[0], FAULT_CORRECTABLE);
  check_backdoor();
endtask
