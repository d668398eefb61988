// Leaky-bucket drain between corrected reads, and crossing with automatic marking off

localparam int unsigned LEAK_TEST_THRESHOLD = 4;
localparam int unsigned LEAK_TEST_INTERVAL = 3000;

// Lines of one rank with known data, each with one symbol error in the given device. Demand
// scrub is off, so a line stays corrupted and every read of it adds exactly one to the bucket.
task automatic leak_lines(int unsigned rank, int unsigned device, int unsigned count,
                          ref line_t lines[$]);
  lines.delete();
  for (int unsigned i = 0; i < count; i++) lines.push_back(random_line_of_rank(rank));
  foreach (lines[i]) write_line(8'h21, lines[i], random_data());
  wait_host_idle();
  foreach (lines[i]) corrupt_line(lines[i], symbol_mask(device, 0));
endtask

// Corrected reads one at a time, each with its CORRECTED record, device mask and no mark
task automatic leak_reads(line_t lines[$], int unsigned first, int unsigned count,
                          int unsigned device, ref record_t collected[$]);
  for (int unsigned i = first; i < first + count; i++) begin
    read_line(8'h22, lines[i]);
    wait_quiet();
    wait_cycles(20);
  end
  pop_records(collected);
  if (count_records(collected, EV_CORRECTED) != count)
    fail($sformatf(
         "%0d CORRECTED records for %0d corrected reads",
         count_records(
             collected, EV_CORRECTED
         ),
         count
         ));
  foreach (collected[i])
    if (collected[i].kind == EV_CORRECTED && collected[i].dev_mask != (10'd1 << device))
      fail($sformatf(
           "CORRECTED record with device mask 0x%03h, expected 0x%03h",
           collected[i].dev_mask,
           10'd1 << device
           ));
endtask

task automatic expect_unmarked(int unsigned rank, ref record_t records[$], input string what);
  bit          valid;
  int unsigned marked;
  read_mark(rank, valid, marked);
  if (valid) fail($sformatf("%s: rank %0d has device %0d marked", what, rank, marked));
  if (count_records(records, EV_DEV_MARKED) != 0) fail($sformatf("%s: DEV_MARKED record", what));
  if (count_records(records, EV_SECOND_DEV) != 0) fail($sformatf("%s: SECOND_DEV record", what));
  expect_no_interrupt(IRQ_DEV_MARKED, what);
endtask

task automatic test_bucket_leak();
  int unsigned     rank = rand_below(RANKS);
  int unsigned     device = rand_below(DEVICES);
  line_t           lines                        [$];
  record_t         records                      [$];
  record_t         tail                         [$];
  longint unsigned begin_cycle;

  watchdog_limit = 150_000;
  start();
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  reg_write(REG_BUCKET_CFG, LEAK_TEST_THRESHOLD);
  reg_write(REG_BUCKET_LEAK, LEAK_TEST_INTERVAL);
  leak_lines(rank, device, 8, lines);
  clear_interrupts();

  // One below the threshold, within one leak step
  begin_cycle = cycle;
  leak_reads(lines, 0, LEAK_TEST_THRESHOLD - 1, device, records);
  expect_unmarked(rank, records, "below the threshold");
  if (cycle - begin_cycle >= LEAK_TEST_INTERVAL)
    fail($sformatf(
         "the first reads took %0d cycles, a leak step is %0d",
         cycle - begin_cycle,
         LEAK_TEST_INTERVAL
         ));

  // Six leak steps with no error empty a bucket of at most three
  wait_cycles(6 * LEAK_TEST_INTERVAL);

  // One more correction leaves the bucket at one, far from the threshold
  begin_cycle = cycle;
  leak_reads(lines, LEAK_TEST_THRESHOLD - 1, 1, device, records);
  expect_unmarked(rank, records, "one correction after the bucket drained");

  // Four more within the same leak step bring it to the threshold at least once, even with one
  // leak between them, so the drain above was no faster than the interval
  leak_reads(lines, LEAK_TEST_THRESHOLD, LEAK_TEST_THRESHOLD, device, records);
  if (cycle - begin_cycle >= LEAK_TEST_INTERVAL)
    fail($sformatf(
         "the last reads took %0d cycles, a leak step is %0d",
         cycle - begin_cycle,
         LEAK_TEST_INTERVAL
         ));
  wait_cycles(20);
  pop_records(tail);
  foreach (tail[i]) records.push_back(tail[i]);
  expect_mark(rank, device, "five corrections within one leak step");
  if (count_records(records, EV_DEV_MARKED) != 1)
    fail($sformatf(
         "%0d DEV_MARKED records after the crossing, expected 1",
         count_records(
             records, EV_DEV_MARKED
         )
         ));
  $display(
      "RESULT bucket_leak: rank %0d device %0d unmarked after %0d corrections, a drain of %0d leak steps and one more, marked after %0d more",
      rank, device, LEAK_TEST_THRESHOLD - 1, 6, LEAK_TEST_THRESHOLD);
endtask

// With AUTO_MARK_ENABLE clear a crossing leaves its CORRECTED records and marks nothing
task automatic test_bucket_no_automark();
  int unsigned rank = rand_below(RANKS);
  int unsigned device = rand_below(DEVICES);
  line_t       lines                        [$];
  record_t     records                      [$];

  watchdog_limit = 100_000;
  start();
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  set_ctrl_bit(CTRL_AUTO_MARK_ENABLE, 0);
  program_buckets(LEAK_TEST_THRESHOLD);
  leak_lines(rank, device, 2 * LEAK_TEST_THRESHOLD, lines);
  clear_interrupts();

  leak_reads(lines, 0, 2 * LEAK_TEST_THRESHOLD, device, records);
  expect_unmarked(rank, records, "crossing with AUTO_MARK_ENABLE clear");
  expect_interrupt(IRQ_CORRECTED, "crossing with AUTO_MARK_ENABLE clear");
  $display(
      "RESULT bucket_no_automark: rank %0d device %0d, %0d corrections at BUCKET_THRESHOLD %0d, %0d records, no mark",
      rank, device, 2 * LEAK_TEST_THRESHOLD, LEAK_TEST_THRESHOLD, records.size());
endtask
