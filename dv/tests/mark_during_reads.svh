// Software marks a device while corrected reads of its rank are in the decoder

localparam int unsigned MARK_ROUNDS = 8;
localparam int unsigned MARK_ROUND_READS = 24;

task automatic test_mark_during_reads();
  int unsigned rank = rand_below(RANKS);
  int unsigned device = rand_below(DEVICES);
  int unsigned hits_before;
  int unsigned hits;
  int unsigned rounds_hit = 0;
  int unsigned uncorr;
  record_t     records[$];

  watchdog_limit = 400_000;
  start();
  set_ctrl_bit(CTRL_AUTO_MARK_ENABLE, 0);
  u_dram.set_dead_device(rank, device, 1);
  $display("[%0d] rank %0d device %0d dead, marked by software only", cycle, rank, device);

  for (int unsigned round = 0; round < MARK_ROUNDS && !verdict_given; round++) begin
    int unsigned rd_before = u_mon.rd_total;
    int unsigned wait_rds = 4 + rand_below(12);
    bit          valid;
    int unsigned marked;

    reg_write(REG_MARK, (32'h1 << MARK_CLEAR) | (32'(rank) << MARK_RANK));
    read_mark(rank, valid, marked);
    if (valid) fail($sformatf("round %0d: MARK still valid after CLEAR", round));
    hits_before = u_dut.u_top_cover.count_mark_reads_in_flight;

    // Every line of the rank goes through the correction stage until the mark lands
    for (int unsigned i = 0; i < MARK_ROUND_READS; i++)
      read_line(8'h40 + 8'(i % 16), random_line_of_rank(rank));
    while (u_mon.rd_total - rd_before < wait_rds && !verdict_given) @(posedge clk);
    reg_write(REG_MARK, (32'h1 << MARK_SET) | (32'(rank) << MARK_RANK) |
              (32'(device) << MARK_DEVICE));
    wait_quiet();
    wait_host_idle();
    wait_cycles(100);

    expect_mark(rank, device, $sformatf("round %0d", round));
    hits = u_dut.u_top_cover.count_mark_reads_in_flight - hits_before;
    if (hits != 0) rounds_hit++;
    $display("[%0d] round %0d: mark after %0d RDs, %0d lines decoded unmarked reached scrub marked",
             cycle, round, wait_rds, hits);
    pop_records(records);
  end

  hits = u_dut.u_top_cover.count_mark_reads_in_flight;
  $display("RESULT mark_during_reads: c_mark_reads_in_flight %0d in %0d rounds, %0d rounds hit",
           hits, MARK_ROUNDS, rounds_hit);
  if (rounds_hit < MARK_ROUNDS / 2)
    fail($sformatf(
         "c_mark_reads_in_flight reached in %0d of %0d rounds, expected at least %0d",
         rounds_hit,
         MARK_ROUNDS,
         MARK_ROUNDS / 2
         ));
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (uncorr != 0) fail($sformatf("CNT_UNCORR %0d with one dead device", uncorr));
  if (model.slverr_beats != 0) fail("SLVERR with one dead device");
  check_backdoor();
endtask
