// A random legal timing set, no faster than the default, under random traffic
function automatic int unsigned at_least(int unsigned value, int unsigned bound);
  return (value < bound) ? bound : value;
endfunction

function automatic timing_t random_slow_timing();
  timing_t t = TIMING_DEFAULT;
  t.cl        = 8'(40 + rand_below(17));
  t.cwl       = t.cl - 8'd2;
  t.rcd       = 8'(39 + rand_below(25));
  t.rp        = 8'(39 + rand_below(25));
  t.ras       = 8'(77 + rand_below(41));
  t.rc        = 8'(at_least(116 + rand_below(41), t.ras + t.rp));
  t.rrd_s     = 8'(8 + rand_below(7));
  t.rrd_l     = 8'(at_least(12 + rand_below(9), t.rrd_s));
  t.ccd_s     = 8'(8 + rand_below(7));
  t.ccd_l     = 8'(at_least(12 + rand_below(9), t.ccd_s));
  t.faw       = 8'(at_least(32 + rand_below(25), 4 * t.rrd_s));
  t.wtr_s     = 8'(6 + rand_below(7));
  t.wtr_l     = 8'(at_least(24 + rand_below(13), t.wtr_s));
  t.rtp       = 8'(18 + rand_below(13));
  t.wr        = 8'(72 + rand_below(41));
  t.rtw       = 8'(8 + rand_below(9));
  t.rank_turn = 8'(2 + rand_below(5));
  t.rfc       = 12'(708 + rand_below(201));
  t.rfcsb     = 12'(312 + rand_below(101));
  t.rfm       = 12'(312 + rand_below(101));
  t.drfm      = 12'(576 + rand_below(201));
  return t;
endfunction

// tREFI stays at its default, because neither the controller's refresh timer nor the DRAM
// model's refresh bound is specified across a change of tREFI
task automatic test_random_timing();
  timing_t     timing = random_slow_timing();
  int unsigned least = (timing.cl + BURST_NCK + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  int unsigned latency = least + rand_below(6);
  traffic_t    traffic = default_traffic();

  watchdog_limit = 400_000;
  start();
  $display(
      "random_timing: CL %0d CWL %0d tRCD %0d tRP %0d tRAS %0d tRC %0d tRRD %0d/%0d tCCD %0d/%0d tFAW %0d tWTR %0d/%0d tRTP %0d tWR %0d tRTW %0d tRANK %0d tRFC %0d tRFCsb %0d tRFM %0d tDRFM %0d, RD_LATENCY %0d",
      timing.cl, timing.cwl, timing.rcd, timing.rp, timing.ras, timing.rc, timing.rrd_s,
      timing.rrd_l, timing.ccd_s, timing.ccd_l, timing.faw, timing.wtr_s, timing.wtr_l, timing.rtp,
      timing.wr, timing.rtw, timing.rank_turn, timing.rfc, timing.rfcsb, timing.rfm, timing.drfm,
      latency);

  // A longer read latency is legal for the old CL too, so it goes first
  if (latency > rd_latency) begin
    set_rd_latency(latency);
    commit_timing(timing);
  end else begin
    commit_timing(timing);
    set_rd_latency(latency);
  end
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(timing, index), timing_mask(index),
               "active set after COMMIT");
  end

  make_hot_set(6, 12);
  u_axi.ar_valid_pct = 80;
  u_axi.aw_valid_pct = 80;
  u_axi.w_valid_pct = 85;
  u_axi.r_ready_pct = 70;
  u_axi.b_ready_pct = 70;
  traffic.operations = 1000;
  traffic.ids = 24;
  random_traffic(traffic);
  wait_quiet();
  foreach (hot_lines[i]) read_line(8'h77, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
endtask
