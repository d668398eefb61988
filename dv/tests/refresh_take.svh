// Sampler draws of nearby cycles, and ACTs after a rank takes all-bank mode

localparam int unsigned ADJACENT_PROB = 32'h0100;
localparam int unsigned ADJACENT_PAIRS = 64;
localparam int unsigned ADJACENT_MAX_READS = 80_000;
localparam int unsigned ADJACENT_MAX_GAP = 2;

localparam int unsigned TAKE_TRIALS = 400;
localparam int unsigned TAKE_POSTPONE = 4;
localparam int unsigned TAKE_HITS = 24;

// Slot-0 log of the sampler test. With the table kept from posting, every DRFM on the pins was
// posted by the sampler for the last ACT of its bank, because the bank takes no ACT between the
// post and its DRFM.
bit              adjacent_monitor = 0;
bit              adjacent_act     [longint unsigned];
bit              adjacent_sampled [longint unsigned];
longint unsigned adjacent_last_act[RANKS][BANKS_PER_RANK];
int unsigned     adjacent_drfm_lost = 0;

always @(posedge clk) begin
  if (adjacent_monitor && rst_n === 1'b1 && phy_cmd0_valid === 1'b1) begin
    case (cmd_e'(phy_cmd0_cmd))
      CMD_ACT: begin
        adjacent_act[cycle] = 1;
        adjacent_last_act[phy_cmd0_rank][phy_cmd0_bank] = cycle;
      end
      CMD_DRFM: begin
        if (adjacent_last_act[phy_cmd0_rank][phy_cmd0_bank] != 0)
          adjacent_sampled[adjacent_last_act[phy_cmd0_rank][phy_cmd0_bank]] = 1;
        else adjacent_drfm_lost++;
      end
      default: ;
    endcase
  end
end

// ACTs one or two cycles after a sampled ACT, and how many of them were sampled
task automatic adjacent_count(output int unsigned pairs, output int unsigned hits);
  pairs = 0;
  hits  = 0;
  foreach (adjacent_sampled[at]) begin
    for (int unsigned gap = 1; gap <= ADJACENT_MAX_GAP; gap++) begin
      if (adjacent_act.exists(at + longint'(gap))) begin
        pairs++;
        if (adjacent_sampled.exists(at + longint'(gap))) hits++;
      end
    end
  end
endtask

// At PROB 0x0100 a fresh draw samples an ACT with probability 1/256 whatever came before it.
// A draw that shares eight of its top bits with the last sampled one is sampled with
// probability 1/2 one cycle later and 1/4 two cycles later, so the limit of pairs / 16 + 2
// keeps a wide gap to both.
task automatic test_sampler_adjacent_draws();
  int unsigned pairs;
  int unsigned hits;
  int unsigned reads = 0;
  int unsigned limit;

  watchdog_limit = 2_000_000;
  start();
  reg_write(HAMMER_REG_POST_LEVEL, HAMMER_POST_LEVEL_MAX);
  reg_write(REG_SAMPLER_PROB, ADJACENT_PROB);
  adjacent_act.delete();
  adjacent_sampled.delete();
  foreach (adjacent_last_act[r, b]) adjacent_last_act[r][b] = 0;
  adjacent_monitor = 1;

  do begin
    for (int unsigned i = 0; i < 1000; i++) begin
      throttle(12);
      read_line(8'(rand_below(64)), line_t'(rand32()));
    end
    reads += 1000;
    adjacent_count(pairs, hits);
  end while (pairs < ADJACENT_PAIRS && reads < ADJACENT_MAX_READS);
  wait_host_idle(100_000);
  adjacent_monitor = 0;
  adjacent_count(pairs, hits);

  limit = pairs / 16 + 2;
  $display("RESULT %s: %0d ACT, %0d sampled, %0d ACT within %0d cycles after a sampled ACT, %0d of them sampled (limit %0d)",
           test_name, adjacent_act.num(), adjacent_sampled.num(), pairs, ADJACENT_MAX_GAP, hits,
           limit);
  if (adjacent_drfm_lost != 0)
    fail($sformatf("%0d DRFM with no ACT of their bank before them", adjacent_drfm_lost));
  if (pairs < ADJACENT_PAIRS)
    fail($sformatf("only %0d ACT within %0d cycles after a sampled ACT, so the traffic missed its purpose",
                   pairs, ADJACENT_MAX_GAP));
  else if (hits > limit)
    fail($sformatf("%0d of %0d ACT within %0d cycles after a sampled ACT were sampled at PROB 0x%04h, limit %0d",
                   hits, pairs, ADJACENT_MAX_GAP, ADJACENT_PROB, limit));
endtask

// Take monitor. A rank takes all-bank mode in the cycle its mode flag falls. When it owed a
// refresh in the cycle before, its whole rank is blocked in that cycle already, so no ACT of
// the rank may be on the pins in the cycle after the take.
bit          take_monitor = 0;
bit          take_same_bank_last[RANKS];
int unsigned take_owed_last     [RANKS];
bit          take_check         [RANKS];
int unsigned take_hits = 0;
int unsigned take_acts_near = 0;
int unsigned take_errors = 0;
string       take_first_error = "";

always @(posedge clk) begin
  if (take_monitor && rst_n === 1'b1) begin
    for (int unsigned r = 0; r < RANKS; r++) begin
      bit          same_bank;
      int unsigned owed;
      bit          act;

      same_bank = u_dut.u_refresh.same_bank[r];
      owed = int'(u_dut.u_refresh.owed_q[r]);
      act = phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_ACT &&
          int'(phy_cmd0_rank) == int'(r);

      if (take_check[r] && act) begin
        if (take_errors == 0)
          take_first_error = $sformatf(
              "ACT of rank %0d bank %0d in cycle %0d, the cycle after the rank took all-bank mode owing a refresh",
              r, phy_cmd0_bank, cycle);
        take_errors++;
        $display("[%0d] take: ACT of rank %0d bank %0d after the take", cycle, r, phy_cmd0_bank);
      end
      if ((take_check[r] || (take_same_bank_last[r] && !same_bank)) && act) take_acts_near++;

      take_check[r] = take_same_bank_last[r] && !same_bank && take_owed_last[r] != 0;
      if (take_check[r]) take_hits++;
      take_same_bank_last[r] = same_bank;
      take_owed_last[r] = owed;
    end
  end else begin
    foreach (take_check[r]) take_check[r] = 0;
  end
end

task automatic take_wait_mode(bit same_bank, string what);
  longint unsigned deadline = cycle + 60_000;
  while (cycle < deadline && u_dut.u_refresh.same_bank != (same_bank ? '1 : '0)) @(posedge clk);
  if (u_dut.u_refresh.same_bank != (same_bank ? '1 : '0))
    fail($sformatf("the ranks did not take %s", what));
endtask

// Both ranks run random reads while REF_SAME_BANK goes back and forth. Each change after
// traffic starts the hammer guard, so from the first change on every ACT posts a DRFM, and a
// rank that owes a refresh in same-bank mode mostly shows a DRFM ahead of it.
task automatic test_mode_take_act_block();
  bit traffic_done = 0;

  watchdog_limit = 4_000_000;
  start();
  set_refresh(1, 1, TAKE_POSTPONE);
  take_wait_mode(1, "same-bank mode");
  foreach (take_same_bank_last[r]) take_same_bank_last[r] = 1;
  take_monitor = 1;

  fork
    begin
      while (!traffic_done) begin
        throttle(12);
        read_line(8'(rand_below(64)), line_t'(rand32()));
      end
    end
    begin
      for (int unsigned trial = 0; trial < TAKE_TRIALS && take_hits < TAKE_HITS; trial++) begin
        wait_cycles(200 + rand_below(2400));
        set_refresh(1, 0, TAKE_POSTPONE);
        take_wait_mode(0, "all-bank mode");
        wait_cycles(200 + rand_below(1200));
        set_refresh(1, 1, TAKE_POSTPONE);
        take_wait_mode(1, "same-bank mode");
      end
      traffic_done = 1;
    end
  join
  wait_host_idle(100_000);
  take_monitor = 0;

  $display("RESULT %s: %0d takes of all-bank mode owing a refresh, %0d ACT of the rank in the take cycle or the one after, %0d after the take",
           test_name, take_hits, take_acts_near, take_errors);
  if (take_errors != 0)
    fail($sformatf("%0d ACT after a take of all-bank mode, first: %s", take_errors,
                   take_first_error));
  else if (take_hits < TAKE_HITS)
    fail($sformatf("only %0d takes of all-bank mode owing a refresh, so the stimulus missed its purpose",
                   take_hits));
endtask
