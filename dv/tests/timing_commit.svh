// Slower shadow set committed under traffic, then the default set again
task automatic test_timing_commit();
  traffic_t traffic = default_traffic();
  timing_t  slow = TIMING_DEFAULT;
  bit       stop = 0;
  bit       busy_seen = 0;

  watchdog_limit = 300_000;
  start();
  make_hot_set(8, 8);
  u_axi.r_ready_pct = 80;
  u_axi.b_ready_pct = 80;

  slow.rcd = 8'd48;
  slow.rp = 8'd48;
  slow.ras = 8'd96;
  slow.rc = 8'd144;
  slow.rrd_s = 8'd10;
  slow.rrd_l = 8'd14;
  slow.ccd_s = 8'd10;
  slow.ccd_l = 8'd14;
  slow.faw = 8'd40;
  slow.wtr_s = 8'd8;
  slow.wtr_l = 8'd28;
  slow.rtp = 8'd20;
  slow.wr = 8'd80;
  slow.rtw = 8'd10;
  slow.rank_turn = 8'd3;
  slow.rfc = 12'd800;
  slow.rfcsb = 12'd360;

  // Shadow registers alone change nothing
  program_shadow(slow);
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(TIMING_DEFAULT, index), timing_mask(index),
               "active set before COMMIT");
    reg_expect(REG_T_BASE + index, timing_word(slow, index), timing_mask(index),
               "shadow set readback");
  end

  fork
    begin
      traffic.operations = 100_000;
      for (int unsigned i = 0; i < traffic.operations && !stop; i++) begin
        throttle(traffic.backlog);
        if (!stop) random_request(traffic);
      end
    end
    begin
      wait_cycles(1500);
      commit_timing(slow);
      busy_seen = commit_busy_seen;
      for (int unsigned i = 0; i < TIMING_REGS; i++) begin
        logic [11:0] index = 12'(4 * i);
        reg_expect(REG_A_BASE + index, timing_word(slow, index), timing_mask(index),
                   "active set after COMMIT");
      end
      wait_cycles(2500);
      stop = 1;
    end
  join

  // Back to the faster default set with the traffic paused, because a faster set may issue
  // in the cycles before the bench sees the switch, when the DRAM model still checks the old set
  wait_quiet();
  commit_timing(TIMING_DEFAULT);
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(TIMING_DEFAULT, index), timing_mask(index),
               "active set after the second COMMIT");
  end
  traffic.operations = 300;
  random_traffic(traffic);

  if (!busy_seen) fail("STATUS.COMMIT_BUSY never read 1 during a commit under traffic");
  wait_host_idle();
  check_backdoor();
endtask
