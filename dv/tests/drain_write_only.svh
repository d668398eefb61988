// Write drains under a saturating write stream with no read queued

localparam int unsigned DRAIN_TEST_WR_MAX = 4;
localparam int unsigned DRAIN_TEST_CYCLES = 4000;

// Full-line writes over both ranks for a measured window, after the write queue has filled.
// Returns the WRs and the drains counted in the window, and the longest gap between two WRs.
task automatic drain_window(int unsigned wr_max, output int unsigned wrs,
                            output int unsigned drains, output longint unsigned longest_gap);
  longint unsigned        begin_cycle;
  longint unsigned        last_wr_cycle;
  int unsigned            wr_before;
  int unsigned            seen;
  logic            [31:0] status;

  set_field(REG_DRAIN_CFG, 0, 8, wr_max);
  sched_stop = 0;
  fork
    feed_writes(1_000_000, 0, 4);
    begin
      // The queue is at WQ_HIGH once the controller is in a drain
      do begin
        wait_cycles(20);
        reg_read(REG_STATUS, status);
      end while (!status[STATUS_DRAIN_MODE] && !verdict_given);
      wait_cycles(300);
      reg_write(REG_CNT_CLEAR, 32'h0);
      begin_cycle = cycle;
      wr_before = wr_commands;
      last_wr_cycle = cycle;
      seen = wr_commands;
      longest_gap = 0;
      while (cycle - begin_cycle < DRAIN_TEST_CYCLES) begin
        @(posedge clk);
        if (wr_commands != seen) begin
          seen = wr_commands;
          last_wr_cycle = cycle;
        end else if (cycle - last_wr_cycle > longest_gap) begin
          longest_gap = cycle - last_wr_cycle;
        end
      end
      reg_field(REG_CNT_DRAIN, 0, 16, drains);
      wrs = wr_commands - wr_before;
      sched_stop = 1;
    end
  join
  wait_quiet(60_000);
  sched_stop = 0;
endtask

task automatic test_drain_write_only();
  int unsigned     base_wrs;
  int unsigned     base_drains;
  int unsigned     wrs;
  int unsigned     drains;
  longint unsigned base_gap;
  longint unsigned gap;

  watchdog_limit = 200_000;
  start();
  wait_recovered();

  // Reference rate with drains as long as DRAIN_CFG allows
  drain_window(255, base_wrs, base_drains, base_gap);

  // Short drains. With no read queued the read minimum never holds the next drain back, so a
  // drain starts for about every WR_MAX WRs. A drain ends on WR_MAX only, because the queue
  // stays above WQ_LOW and no read is queued, so there are never more drains than WR_MAX
  // divides into the WRs, plus the one open at the start of the window.
  drain_window(DRAIN_TEST_WR_MAX, wrs, drains, gap);
  $display(
      "RESULT drain_write_only: WR_MAX %0d gave %0d WRs in %0d drains (%0d.%02d WRs a drain), WR_MAX 255 gave %0d WRs in %0d drains, longest WR gap %0d and %0d cycles, %0d cycles each",
      DRAIN_TEST_WR_MAX, wrs, drains, (drains == 0) ? 0 : wrs / drains,
      (drains == 0) ? 0 : (100 * wrs / drains) % 100, base_wrs, base_drains, gap, base_gap,
      DRAIN_TEST_CYCLES);
  if (base_wrs == 0 || wrs == 0) fail("no WR issued in a measured window");
  if (drains * DRAIN_TEST_WR_MAX > wrs + DRAIN_TEST_WR_MAX)
    fail($sformatf(
         "%0d drains for %0d WRs, more than one per DRAIN_CFG.WR_MAX %0d",
         drains,
         wrs,
         DRAIN_TEST_WR_MAX
         ));
  if (2 * DRAIN_TEST_WR_MAX * (drains + 1) < wrs)
    fail($sformatf(
         "%0d drains for %0d WRs at DRAIN_CFG.WR_MAX %0d with no read queued, below one per %0d WRs",
         drains,
         wrs,
         DRAIN_TEST_WR_MAX,
         2 * DRAIN_TEST_WR_MAX
         ));

  // Short drains do not slow the write stream, because no read competes for the bus
  if (10 * wrs < 9 * base_wrs)
    fail($sformatf(
         "%0d WRs at DRAIN_CFG.WR_MAX %0d against %0d at 255 in %0d cycles",
         wrs,
         DRAIN_TEST_WR_MAX,
         base_wrs,
         DRAIN_TEST_CYCLES
         ));

  // Both ranks may refresh back to back, which stops every WR for two tRFC
  if (gap > 2 * cycles_of(timing_active.rfc))
    fail($sformatf(
         "%0d cycles without a WR under a saturating write stream, more than two tRFC", gap));
endtask
