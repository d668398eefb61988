// Same-bank refresh at POSTPONE 0 under write-heavy traffic

// At POSTPONE 0 one owed refresh is the limit, so a rank must finish its round of four REFsb
// within one tREFI of the tick. We use a short tRFCsb, with rows held open by hot lines and
// writes, at MAINT_HIT 0 and the smallest tREFI that the programming limits admit there. The
// short form asks for tREFI 480 nCK, which lies outside both limits, so its COMMIT must be
// refused with every register as it was, and scheduling goes on at the default set.
// The DRAM model checks the postponement bound at every tick, and the most owed it counted in
// any cycle is reported.
localparam int unsigned LIMIT_ONE_REFI_SHORT = 480;
localparam int unsigned LIMIT_ONE_ROUNDS = 50;
localparam int unsigned LIMIT_ONE_CHUNKS = 12;

task automatic test_refresh_limit_one_samebank(bit short_form);
  traffic_t        traffic = default_traffic();
  timing_t         timing = limit_short_timing(LIMIT_ONE_REFI_SHORT);
  longint unsigned begin_cycle;
  longint unsigned intervals;
  longint          most_owed[RANKS];
  int unsigned     refsb_before;
  int unsigned     acts_before;
  int unsigned     rounds = 0;
  bit              done = 0;
  string           name = short_form ? "refresh_limit_one_samebank_short" : "refresh_limit_one_samebank";

  watchdog_limit = 900_000;
  foreach (most_owed[r]) most_owed[r] = 0;

  // MAINT_HIT, then the mode and POSTPONE at the default set, then the commit
  start();
  set_maint_hit(0);
  set_refresh(1, 1, 0);
  if (short_form) begin
    $display("%s: %s, inside the limits %0d", name, limit_text(timing, 0, 0, 1), limits_ok(timing, 0, 0, 1));
    if (limits_ok(timing, 0, 0, 1)) fail($sformatf("%s: bench fault, the set lies inside the limits", name));
    limit_commit_refused(timing, {name, ": COMMIT at tREFI 480 nCK"});
    traffic.operations = 600;
    random_traffic(traffic);
    wait_host_idle();
    check_backdoor();
    return;
  end
  timing.refi = 16'(limit_least_refi(timing, 0, 0, 1));
  $display("%s: %s", name, limit_text(timing, 0, 0, 1));
  commit_timing(timing);
  begin_cycle = cycle;
  refsb_before = u_dram.cnt_refsb;
  acts_before = u_dram.cnt_act;

  fork
    while (!done) begin
      @(posedge clk);
      for (int unsigned r = 0; r < RANKS; r++)
        if (u_dram.owed_refreshes(r) > most_owed[r]) most_owed[r] = u_dram.owed_refreshes(r);
    end
    begin
      make_hot_set(16, 8);
      traffic.operations = 1000;
      traffic.write_pct = 70;
      traffic.partial_pct = 10;
      traffic.hot_pct = 50;
      traffic.max_len = 4;
      traffic.backlog = 16;
      for (int unsigned chunk = 0; chunk < LIMIT_ONE_CHUNKS && rounds < LIMIT_ONE_ROUNDS; chunk++) begin
        random_traffic(traffic);
        rounds = (u_dram.cnt_refsb - refsb_before) / (RANKS * BANKS_PER_GROUP);
      end
      wait_host_idle(50_000);
      done = 1;
    end
  join

  intervals = (cycle - begin_cycle) * NCK_PER_CYCLE / timing.refi;
  rounds = (u_dram.cnt_refsb - refsb_before) / (RANKS * BANKS_PER_GROUP);
  $display(
      "RESULT refresh_limit_one_samebank: tREFI %0d nCK, %0d refresh intervals, %0d REFsb rounds per rank, %0d ACT, most owed by the DRAM model %0d and %0d, limit 1",
      timing.refi, intervals, rounds, u_dram.cnt_act - acts_before, most_owed[0], most_owed[RANKS-1]);
  if (rounds < LIMIT_ONE_ROUNDS || u_dram.cnt_act - acts_before < 1000)
    fail($sformatf("%0d REFsb rounds and %0d ACT, so the stimulus missed its purpose", rounds,
                   u_dram.cnt_act - acts_before));
  check_backdoor();
endtask
