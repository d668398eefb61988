// Dead devices, marking by the leaky bucket and marked-mode corrections

// Twelve corrected lines mark a device. The crossing record is then the thirteenth, so it
// still fits the 16-entry record FIFO when every earlier record is a CORRECTED one.
localparam int unsigned MARK_THRESHOLD = 12;

// The slowest leak, so that no bucket falls within a run
task automatic program_buckets(int unsigned threshold);
  reg_write(REG_BUCKET_CFG, threshold);
  reg_write(REG_BUCKET_LEAK, 32'h00FF_FFFF);
endtask

task automatic read_mark(int unsigned rank, output bit valid, output int unsigned device);
  logic [31:0] mark;
  reg_read(REG_MARK, mark);
  valid  = mark[8*rank];
  device = (mark >> (8 * rank + 4)) & 32'hF;
endtask

function automatic line_t random_line_of_rank(int unsigned rank);
  return make_line(rank, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128));
endfunction

// Symbol errors in one device: one symbol in codeword 0, or one in each codeword
function automatic raw_t symbol_mask(int unsigned device, bit every_codeword);
  raw_t mask = '0;
  for (int unsigned c = 0; c < CODEWORDS; c++) begin
    int unsigned beat = 2 * c + rand_below(2);
    if (c == 0 || every_codeword) mask[raw_bit(beat, device)+:8] = 8'(1 + rand_below(255));
  end
  return mask;
endfunction

function automatic int unsigned other_device(int unsigned device);
  return (device + 1 + rand_below(DEVICES - 1)) % DEVICES;
endfunction

task automatic expect_no_interrupt(int unsigned bit_index, string what);
  logic [31:0] status;
  reg_read(REG_INT_STATUS, status);
  if (status[bit_index])
    fail($sformatf("%s: INT_STATUS bit %0d is set (INT_STATUS 0x%03h)", what, bit_index, status));
endtask

task automatic expect_mark(int unsigned rank, int unsigned device, string what);
  bit          valid;
  int unsigned marked;
  read_mark(rank, valid, marked);
  if (!valid || marked != device)
    fail($sformatf(
         "%s: MARK shows rank %0d valid %0d device %0d, expected device %0d",
         what,
         rank,
         valid,
         marked,
         device
         ));
  read_mark(1 - rank, valid, marked);
  if (valid) fail($sformatf("%s: rank %0d is marked too (device %0d)", what, 1 - rank, marked));
endtask

// Kill a device and read its rank one line at a time until the bucket marks it
task automatic mark_dead_device(int unsigned rank, int unsigned device);
  record_t         records             [$];
  bit              valid = 0;
  int unsigned     marked;
  longint unsigned begin_cycle = cycle;

  u_dram.set_dead_device(rank, device, 1);
  while (!valid && !verdict_given) begin
    read_line(8'h51, random_line_of_rank(rank));
    wait_quiet();
    wait_cycles(20);
    read_mark(rank, valid, marked);
    if (cycle - begin_cycle > 50_000) fail("the bucket of a dead device never marked it");
  end
  expect_mark(rank, device, "after marking a dead device");
  wait_host_idle();
  wait_cycles(200);
  pop_records(records);
  clear_interrupts();
endtask

// RD commands to a rank that were in the PHY or the correction path at a cycle
function automatic int unsigned rds_near(int unsigned rank, longint unsigned at);
  int unsigned count = 0;
  foreach (u_mon.rd_cycles[line])
  if (line_to_loc(line).rank == rank)
    foreach (u_mon.rd_cycles[line][i])
    if (u_mon.rd_cycles[line][i] <= at && u_mon.rd_cycles[line][i] + rd_latency + 8 >= at) count++;
  return count;
endfunction

// One read, its demand scrub, and the records they leave
task automatic read_and_collect(line_t line, ref record_t collected[$]);
  record_t records[$];
  read_line(8'h52, line);
  wait_host_idle();
  wait_cycles(200);
  pop_records(records);
  foreach (records[i]) collected.push_back(records[i]);
endtask

task automatic test_ecc_dead_device_marking();
  int unsigned     rank = rand_below(RANKS);
  int unsigned     device = rand_below(DEVICES);
  traffic_t        traffic = default_traffic();
  record_t         records                      [$];
  int unsigned     uncorr;
  int unsigned     in_flight = 0;
  int unsigned     phy_in_flight = 0;
  int unsigned     decoding;
  int unsigned     corrected_before;
  longint unsigned marked_at = 0;
  bit              stop = 0;
  bit              valid;
  int unsigned     marked;
  record_t         collected                    [$];

  watchdog_limit = 400_000;
  start();
  program_buckets(MARK_THRESHOLD);
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_DEV_MARKED);

  // Three quarters of the hot lines lie in the rank of the dead device
  hot_lines.delete();
  for (int unsigned i = 0; i < 64; i++)
    hot_lines.push_back(random_line_of_rank((i % 4 == 3) ? 1 - rank : rank));
  traffic.operations = 1200;
  traffic.hot_pct = 85;
  traffic.backlog = 8;
  traffic.ids = 24;
  u_axi.r_ready_pct = 90;
  u_axi.b_ready_pct = 90;
  u_dram.set_dead_device(rank, device, 1);
  $display("[%0d] rank %0d device %0d dead", cycle, rank, device);

  // Single reads bring the bucket two short of the threshold. A read and its demand scrub
  // each add one, and each leaves one CORRECTED record.
  while (count_records(
      collected, EV_CORRECTED
  ) + 2 < MARK_THRESHOLD && !verdict_given)
    read_and_collect(random_line_of_rank(rank), collected);
  if (count_records(collected, EV_DEV_MARKED) != 0) fail("the device was marked too early");

  // A burst of reads to the rank then crosses the threshold with the rest of it in flight,
  // and random traffic runs on. Only IRQ_DEV_MARKED is enabled, so irq rises with the mark.
  for (int unsigned i = 0; i < 24; i++) read_line(8'h80 + 8'(i), random_line_of_rank(rank));
  fork
    begin
      random_traffic(traffic);
      stop = 1;
    end
    begin
      while (irq !== 1'b1 && !stop) @(posedge clk);
      if (irq === 1'b1) begin
        marked_at = cycle;
        in_flight = model.outstanding_beats_of_rank(rank);
        phy_in_flight = u_mon.rd_total - u_mon.rd_returns;
      end
    end
  join
  wait_quiet();
  decoding = rds_near(rank, marked_at);
  $display(
      "[%0d] marked at cycle %0d with %0d reads of rank %0d outstanding, %0d RD in the PHY, %0d RD of the rank in the PHY or the decoder",
      cycle, marked_at, in_flight, rank, phy_in_flight, decoding);
  if (marked_at == 0) fail("irq never rose for IRQ_DEV_MARKED");
  else if (decoding == 0) fail("no read of the dead device's rank was in flight at the mark");

  // Traffic after the mark reads the same lines again
  foreach (hot_lines[i]) read_line(8'h77, hot_lines[i]);
  wait_host_idle();
  wait_cycles(200);

  expect_mark(rank, device, "after random traffic");
  expect_interrupt(IRQ_DEV_MARKED, "device marked by its bucket");
  expect_no_interrupt(IRQ_SECOND_DEV, "one dead device");
  expect_no_interrupt(IRQ_UNCORR_READ, "one dead device");
  expect_no_interrupt(IRQ_MERGE_FAIL, "one dead device");
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (uncorr != 0) fail($sformatf("CNT_UNCORR %0d with one dead device", uncorr));
  if (model.slverr_beats != 0) fail("SLVERR with one dead device");

  pop_records(records);
  if (count_records(records, EV_DEV_MARKED) != 1)
    fail($sformatf("%0d DEV_MARKED records, expected 1", count_records(records, EV_DEV_MARKED)));
  corrected_before = count_records(collected, EV_CORRECTED);
  foreach (records[i]) begin
    if (records[i].kind == EV_DEV_MARKED) break;
    if (records[i].kind == EV_CORRECTED) corrected_before++;
  end
  // The DEV_MARKED record may be written some cycles after the crossing, so CORRECTED records
  // of later lines of the burst can come first. The exact count is checked after CLEAR, where
  // the lines come one at a time.
  $display("[%0d] marked after %0d corrected lines", cycle, corrected_before);
  if (corrected_before < MARK_THRESHOLD)
    fail($sformatf(
         "marked after %0d corrected lines, BUCKET_THRESHOLD is %0d",
         corrected_before,
         MARK_THRESHOLD
         ));
  foreach (records[i]) begin
    if (records[i].kind == EV_DEV_MARKED &&
        (records[i].rank != rank || records[i].dev_mask != (10'd1 << device)))
      fail($sformatf(
           "DEV_MARKED record rank %0d mask 0x%03h, expected rank %0d mask 0x%03h",
           records[i].rank,
           records[i].dev_mask,
           rank,
           10'd1 << device
           ));
    if (records[i].kind != EV_DEV_MARKED && records[i].kind != EV_CORRECTED)
      fail($sformatf("record of kind %0d with one dead device", records[i].kind));
  end

  // CLEAR empties the buckets, so exactly MARK_THRESHOLD corrected lines mark the device again
  reg_write(REG_MARK, (32'h1 << MARK_CLEAR) | (32'(rank) << MARK_RANK));
  read_mark(rank, valid, marked);
  if (valid) fail("MARK still valid after CLEAR");
  pop_records(records);
  collected.delete();
  while (count_records(
      collected, EV_DEV_MARKED
  ) == 0 && collected.size() < 4 * MARK_THRESHOLD && !verdict_given)
    read_and_collect(random_line_of_rank(rank), collected);
  corrected_before = 0;
  foreach (collected[i]) begin
    if (collected[i].kind == EV_DEV_MARKED) break;
    if (collected[i].kind == EV_CORRECTED) corrected_before++;
  end
  $display("[%0d] marked again after %0d corrected lines", cycle, corrected_before);
  if (count_records(collected, EV_DEV_MARKED) != 1)
    fail($sformatf(
         "%0d DEV_MARKED records after CLEAR and %0d corrected lines",
         count_records(
             collected, EV_DEV_MARKED
         ),
         corrected_before
         ));
  else if (corrected_before != MARK_THRESHOLD)
    fail($sformatf(
         "marked again after %0d corrected lines, BUCKET_THRESHOLD is %0d",
         corrected_before,
         MARK_THRESHOLD
         ));
  expect_mark(rank, device, "after CLEAR and more corrected lines");
  check_backdoor();
endtask

task automatic test_ecc_marked_plus_one();
  int unsigned rank = rand_below(RANKS);
  int unsigned device = rand_below(DEVICES);
  line_t       lines                        [$];
  raw_t        clean                        [$];
  record_t     collected                    [$];
  int unsigned uncorr;
  int unsigned drops;

  watchdog_limit = 400_000;
  start();
  program_buckets(MARK_THRESHOLD);
  mark_dead_device(rank, device);

  for (int unsigned i = 0; i < 16; i++) begin
    lines.push_back(random_line_of_rank(rank));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
  foreach (lines[i]) begin
    dram_loc_t loc = line_to_loc(lines[i]);
    clean.push_back(u_dram.peek(loc.rank, loc.bank, loc.row, loc.col));
  end

  // One further symbol error in another device, in one codeword or in all four
  foreach (lines[i]) begin
    dram_loc_t   loc = line_to_loc(lines[i]);
    int unsigned other = other_device(device);
    raw_t        repaired;
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, symbol_mask(other, i % 2));
    collected.delete();
    read_and_collect(lines[i], collected);
    if (count_records(collected, EV_CORRECTED, line_addr(lines[i])) == 0)
      fail($sformatf("no CORRECTED record for line 0x%07h", lines[i]));
    foreach (collected[r])
    if (collected[r].kind == EV_CORRECTED && collected[r].addr == line_addr(
            lines[i]
        ) && !collected[r].dev_mask[other])
      fail($sformatf(
           "CORRECTED record mask 0x%03h for line 0x%07h leaves out device %0d",
           collected[r].dev_mask,
           lines[i],
           other
           ));

    // A correction outside the marked device is scrubbed back
    repaired = u_dram.peek(loc.rank, loc.bank, loc.row, loc.col);
    if (repaired != clean[i])
      fail($sformatf(
           "line 0x%07h was not written back after a correction in device %0d", lines[i], other));
  end

  expect_mark(rank, device, "after marked-mode corrections");
  expect_no_interrupt(IRQ_UNCORR_READ, "marked device plus one symbol");
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  reg_field(REG_CNT_DEMAND_DROP, 0, 16, drops);
  if (uncorr != 0) fail($sformatf("CNT_UNCORR %0d for marked device plus one symbol", uncorr));
  if (drops != 0) fail($sformatf("CNT_DEMAND_DROP %0d for one read at a time", drops));
  if (model.slverr_beats != 0) fail("SLVERR for marked device plus one symbol");
  check_backdoor();
endtask

task automatic test_ecc_second_dead_device();
  int unsigned rank = rand_below(RANKS);
  int unsigned device = rand_below(DEVICES);
  int unsigned second = other_device(device);
  line_t       failing                       [$];
  line_t       poisoned                      [$];
  line_t       others                        [$];
  int unsigned writes_before                 [$];
  record_t     collected                     [$];
  record_t     records                       [$];
  int unsigned uncorr_before;
  int unsigned uncorr;

  watchdog_limit = 400_000;
  start();
  program_buckets(MARK_THRESHOLD);
  mark_dead_device(rank, device);

  for (int unsigned i = 0; i < MARK_THRESHOLD + 4; i++) begin
    failing.push_back(random_line_of_rank(rank));
    write_line(8'h01, failing[i], random_data());
  end
  for (int unsigned i = 0; i < 8; i++) begin
    poisoned.push_back(random_line_of_rank(rank));
    write_line(8'h02, poisoned[i], random_data());
  end
  for (int unsigned i = 0; i < 24; i++) begin
    others.push_back(random_line_of_rank(1 - rank));
    write_line(8'h03, others[i], random_data());
  end
  wait_host_idle();

  // The second device starts failing with single symbols: corrected lines fill its bucket
  foreach (failing[i]) begin
    dram_loc_t loc = line_to_loc(failing[i]);
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, symbol_mask(second, i % 2));
    read_and_collect(failing[i], collected);
  end
  if (count_records(collected, EV_SECOND_DEV) != 1)
    fail($sformatf(
         "%0d SECOND_DEV records after %0d corrected lines in device %0d of marked rank %0d",
         count_records(
             collected, EV_SECOND_DEV
         ),
         failing.size(),
         second,
         rank
         ));
  foreach (collected[i])
    if (collected[i].kind == EV_SECOND_DEV &&
      (collected[i].rank != rank || collected[i].dev_mask != (10'd1 << second)))
      fail($sformatf(
           "SECOND_DEV record rank %0d mask 0x%03h, expected rank %0d mask 0x%03h",
           collected[i].rank,
           collected[i].dev_mask,
           rank,
           10'd1 << second
           ));
  if (count_records(collected, EV_DEV_MARKED) != 0) fail("a second DEV_MARKED record");
  expect_interrupt(IRQ_SECOND_DEV, "second failing device in a marked rank");
  expect_mark(rank, device, "after a second failing device");
  expect_no_interrupt(IRQ_UNCORR_READ, "second device with single symbols");

  // Then the second device dies: its rank's reads are poisoned, the other rank is untouched
  clear_interrupts();
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr_before);
  u_dram.set_dead_device(rank, second, 1);
  foreach (poisoned[i]) begin
    model.set_fault(poisoned[i], FAULT_UNCORRECTABLE);
    writes_before.push_back(u_mon.writes_of(poisoned[i]));
  end
  fork
    begin
      foreach (poisoned[i]) begin
        read_line(8'h60 + 8'(i), poisoned[i]);
        wait_cycles(rand_below(20));
      end
    end
    begin
      for (int unsigned n = 0; n < 200; n++) begin
        line_t line = others[rand_below(others.size())];
        throttle(4);
        if (rand_pct(40))
          write_line(8'h70 + 8'(n % 8), line, random_data(), rand_pct(30
                     ) ? random_strb() : STRB_FULL);
        else read_line(8'h78 + 8'(n % 8), line);
      end
    end
  join
  wait_host_idle();
  wait_cycles(200);

  if (model.slverr_beats != poisoned.size())
    fail($sformatf(
         "%0d SLVERR beats for %0d reads with two dead devices", model.slverr_beats, poisoned.size()
         ));
  expect_interrupt(IRQ_UNCORR_READ, "two dead devices in one rank");
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (uncorr - uncorr_before != poisoned.size())
    fail($sformatf(
         "CNT_UNCORR rose by %0d for %0d poisoned reads", uncorr - uncorr_before, poisoned.size()));
  pop_records(records);
  foreach (poisoned[i]) begin
    if (count_records(records, EV_UNCORR_READ, line_addr(poisoned[i])) != 1)
      fail($sformatf(
           "%0d UNCORR_READ records for line 0x%07h",
           count_records(
               records, EV_UNCORR_READ, line_addr(poisoned[i])
           ),
           poisoned[i]
           ));
    if (u_mon.writes_of(poisoned[i]) != writes_before[i])
      fail($sformatf("poisoned line 0x%07h was written back", poisoned[i]));
  end
  foreach (records[i]) begin
    if (records[i].kind != EV_UNCORR_READ)
      fail($sformatf("record of kind %0d while only poisoned reads were expected", records[i].kind
           ));
    else if (records[i].rank != rank)
      fail($sformatf("UNCORR_READ record names rank %0d", records[i].rank));
  end
  expect_mark(rank, device, "after the second device died");

  // Every line of the other rank still holds its data
  foreach (others[i]) read_line(8'h7F, others[i]);
  wait_host_idle();
  check_backdoor();
endtask
