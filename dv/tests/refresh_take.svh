// Sampler draws of nearby cycles, and ACTs after a rank takes all-bank mode

localparam int unsigned ADJACENT_PROB = 32'h0100;
localparam int unsigned ADJACENT_PAIRS = 64;
localparam int unsigned ADJACENT_MAX_READS = 80_000;
localparam int unsigned ADJACENT_MAX_GAP = 2;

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

// Take test. A CTRL write that clears REF_SAME_BANK while a rank in same-bank mode owes a
// refresh closes the whole rank to ACTs from the cycle after its access phase, by the early
// close before the take and by the all-bank refresh block after it. With the access phase ending
// in cycle W, no ACT of the rank may reach the pins from W + 3 until the REFab that brings its
// owed count to zero. Everything here is taken from the pins and the APB bus.
localparam int unsigned TAKE_TRIALS = 160;
localparam int unsigned TAKE_POSTPONE = 4;
localparam int unsigned TAKE_HITS = 24;
localparam int unsigned TAKE_FOCUS_PCT = 60;

// Every TAKE_CONTROL_EVERY-th trial is a control. At its chance it writes CTRL with
// REF_SAME_BANK still set, and we count whether the ACT that the pins predict for W + 3 comes.
localparam int unsigned TAKE_CONTROL_EVERY = 4;

// A CTRL write takes 16 wait states, so its access phase ends about 18 cycles after the call.
// The first write of the test measures the distance from the call to W + 3.
localparam int unsigned TAKE_LEAD = 21;

// Due cycles are placed from init_cycle, which may sit a cycle or two off the rise that the
// controller counts from. A write whose W + 1 lies this close to a due cycle is left unchecked
// and counted as skipped, so that such an offset cannot change an owed count.
localparam int unsigned TAKE_DUE_MARGIN = 4;

bit              take_monitor = 0;
int              take_focus_rank = -1;
longint unsigned take_act_recent[RANKS][4];
longint unsigned take_group_act [RANKS][BANKS_PER_RANK / BANKS_PER_GROUP];
bit              take_open      [RANKS][BANKS_PER_RANK];
bit              take_drfm_owed [RANKS][BANKS_PER_RANK];
longint unsigned take_ready_at  [RANKS][BANKS_PER_RANK];
int unsigned     take_reads     [RANKS][BANKS_PER_RANK];
int unsigned     take_refsb     [RANKS][BANKS_PER_GROUP];
int unsigned     take_refab     [RANKS];
bit              take_same_bank [RANKS];
bit              take_mode_known[RANKS];
bit              take_guard     [RANKS];

// Open check windows, one per rank
bit              take_window      [RANKS];
longint unsigned take_window_write[RANKS];
longint unsigned take_window_from [RANKS];
int unsigned     take_window_owed [RANKS];
bit              take_window_case [RANKS];
bit              take_window_refsb[RANKS];

longint unsigned take_write_seen = 0;
int unsigned     take_lead = TAKE_LEAD;
bit              take_control = 0;
longint unsigned take_control_at = 0;
int unsigned     take_controls = 0;
int unsigned     take_control_hits = 0;

int unsigned     take_windows = 0;
int unsigned     take_reached = 0;
int unsigned     take_skipped = 0;
int unsigned     take_let_through = 0;
int unsigned     take_errors = 0;
string           take_first_error = "";

function automatic longint unsigned take_interval();
  return longint'(cycles_of(timing_active.refi));
endfunction

// Refreshes due before cycle at
function automatic longint unsigned take_dues_before(longint unsigned at);
  if (at <= init_cycle + take_interval()) return 0;
  return (at - init_cycle - 1) / take_interval();
endfunction

function automatic bit take_near_due(longint unsigned at);
  longint unsigned offset;
  if (at + TAKE_DUE_MARGIN < init_cycle + take_interval()) return 0;
  offset = (at + TAKE_DUE_MARGIN - init_cycle) % take_interval();
  return offset <= 2 * TAKE_DUE_MARGIN;
endfunction

function automatic int unsigned take_paid(int unsigned rank);
  int unsigned least = take_refsb[rank][0];
  for (int unsigned set = 1; set < BANKS_PER_GROUP; set++)
    if (take_refsb[rank][set] < least) least = take_refsb[rank][set];
  return take_refab[rank] + least;
endfunction

// Owed count in cycle at, with every command up to the current cycle counted
function automatic int take_owed(int unsigned rank, longint unsigned at);
  return int'(take_dues_before(at)) - int'(take_paid(rank));
endfunction

function automatic bit take_round_done(int unsigned rank);
  for (int unsigned set = 1; set < BANKS_PER_GROUP; set++)
    if (take_refsb[rank][set] != take_refsb[rank][0]) return 0;
  return 1;
endfunction

// A bank of sets 1 to 3 with a read waiting whose ACT the pin view allows first in cycle at,
// or -1. A bank that was free earlier would mostly have taken its ACT already, so only the
// first legal cycle predicts an ACT in cycle at. Its readiness in the controller is not visible
// at the pins, and the control trials measure how often the prediction holds.
function automatic int take_exact_bank(int unsigned rank, longint unsigned at);
  if (take_act_recent[rank][0] + longint'(cycles_of(timing_active.rrd_s)) > at) return -1;
  if (take_act_recent[rank][3] + longint'(cycles_of(timing_active.faw)) > at) return -1;
  for (int unsigned bank = 0; bank < BANKS_PER_RANK; bank++) begin
    if (bank % BANKS_PER_GROUP == 0) continue;
    if (take_open[rank][bank] || take_drfm_owed[rank][bank] || take_reads[rank][bank] == 0)
      continue;
    if (take_ready_at[rank][bank] != at) continue;
    if (take_group_act[rank][bank / BANKS_PER_GROUP] + longint'(cycles_of(timing_active.rrd_l)) > at)
      continue;
    return int'(bank);
  end
  return -1;
endfunction

function automatic void take_busy(int unsigned rank, int unsigned bank, longint unsigned ready_from);
  if (take_ready_at[rank][bank] < ready_from) take_ready_at[rank][bank] = ready_from;
endfunction

function automatic void take_command(logic valid, logic [3:0] command, logic [RANK_W-1:0] rank_bits,
                                     logic [BANK_W-1:0] bank_bits, logic ap);
  int unsigned rank = int'(rank_bits);
  int unsigned bank = int'(bank_bits);
  if (valid !== 1'b1) return;
  case (cmd_e'(command))
    CMD_ACT: begin
      if (take_window[rank] && cycle >= take_window_from[rank]) begin
        if (take_errors == 0)
          take_first_error = $sformatf(
              "ACT of rank %0d bank %0d in cycle %0d after the CTRL write clearing REF_SAME_BANK that ended in cycle %0d, with %0d refreshes owed",
              rank, bank, cycle, take_window_write[rank], take_window_owed[rank]);
        take_errors++;
        $display("[%0d] take: ACT of rank %0d bank %0d inside the block", cycle, rank, bank);
      end
      if (take_window[rank] && cycle < take_window_from[rank] && bank % BANKS_PER_GROUP != 0)
        take_let_through++;
      if (cycle == take_control_at && rank == take_focus_rank && bank % BANKS_PER_GROUP != 0)
        take_control_hits++;
      for (int i = 3; i > 0; i--) take_act_recent[rank][i] = take_act_recent[rank][i-1];
      take_act_recent[rank][0] = cycle;
      take_group_act[rank][bank / BANKS_PER_GROUP] = cycle;
      take_open[rank][bank] = 1;
      take_drfm_owed[rank][bank] = take_guard[rank];
      take_busy(rank, bank, cycle + longint'(cycles_of(timing_active.rc)));
    end
    CMD_RD, CMD_WR: begin
      if (cmd_e'(command) == CMD_RD && take_reads[rank][bank] != 0) take_reads[rank][bank]--;
      if (ap) take_open[rank][bank] = 0;
    end
    CMD_PRE: begin
      take_open[rank][bank] = 0;
      take_busy(rank, bank, cycle + longint'(cycles_of(timing_active.rp)));
    end
    CMD_DRFM: begin
      take_drfm_owed[rank][bank] = 0;
      take_busy(rank, bank, cycle + longint'(cycles_of(timing_active.drfm)));
    end
    CMD_REFSB: begin
      int unsigned paid = take_paid(rank);
      take_refsb[rank][bank % BANKS_PER_GROUP]++;
      if (take_window[rank] && take_paid(rank) != paid) take_window_owed[rank]--;
      for (int unsigned other = bank % BANKS_PER_GROUP; other < BANKS_PER_RANK; other += BANKS_PER_GROUP)
        take_busy(rank, other, cycle + longint'(cycles_of(timing_active.rfcsb)));
      if (take_window[rank]) take_window_refsb[rank] = 1;
    end
    CMD_REFAB: begin
      take_refab[rank]++;
      if (take_window[rank]) take_window_owed[rank]--;
      for (int unsigned other = 0; other < BANKS_PER_RANK; other++)
        take_busy(rank, other, cycle + longint'(cycles_of(timing_active.rfc)));
    end
    default: ;
  endcase
endfunction

always @(posedge clk) begin
  if (take_monitor && rst_n === 1'b1) begin
    take_command(phy_cmd0_valid, phy_cmd0_cmd, phy_cmd0_rank, phy_cmd0_bank, phy_cmd0_ap);
    take_command(phy_cmd1_valid, phy_cmd1_cmd, phy_cmd1_rank, phy_cmd1_bank, phy_cmd1_ap);

    // A window closes with the command that pays the last refresh owed at the write. Refreshes
    // that fall due later keep the rank blocked, but they are not judged here.
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (take_window[r] && take_window_owed[r] == 0) begin
        take_window[r] = 0;
        if (take_window_case[r] && !take_window_refsb[r]) take_reached++;
      end
    end

    // CTRL writes as the register block takes them
    if (psel && penable && pready && pwrite && !pslverr && paddr == REG_CTRL && pstrb[0]) begin
      bit same_bank;
      same_bank = pwdata[CTRL_REF_SAME_BANK];
      take_write_seen = cycle;
      if (take_control && take_focus_rank >= 0 && same_bank) begin
        int unsigned focus = take_focus_rank;
        if (take_same_bank[focus] && take_owed(focus, cycle + 1) == 1 && take_round_done(focus) &&
            take_exact_bank(focus, cycle + 3) >= 0) begin
          take_controls++;
          take_control_at = cycle + 3;
        end
      end
      for (int unsigned r = 0; r < RANKS; r++) begin
        int owed;
        owed = take_owed(r, cycle + 1);
        if (take_same_bank[r] && !same_bank) begin
          if (take_near_due(cycle + 1)) begin
            take_skipped++;
          end else if (owed >= 1) begin
            take_windows++;
            take_window[r] = 1;
            take_window_write[r] = cycle;
            take_window_from[r] = cycle + 3;
            take_window_owed[r] = owed;
            take_window_refsb[r] = 0;
            take_window_case[r] = take_mode_known[r] && owed == 1 && take_round_done(r) &&
                                  take_exact_bank(r, cycle + 3) >= 0;
          end
          take_mode_known[r] = 0;
        end else if (!take_same_bank[r] && same_bank) begin
          take_mode_known[r] = owed == 0 && !take_near_due(cycle + 1);
        end
        take_same_bank[r] = same_bank;
      end
    end
  end
end

// Every write starts one cycle after a clock edge, so the lead from the call to W is the same
task automatic take_write_mode(logic [31:0] ctrl, bit same_bank);
  longint unsigned called;
  @(posedge clk);
  #1;
  called = cycle;
  ctrl[CTRL_REF_SAME_BANK] = same_bank;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_SAME_BANK");
  take_lead = int'(take_write_seen - called) + 3;
  ref_same_bank = same_bank;
  u_dram.set_refresh(1, same_bank, TAKE_POSTPONE);
endtask

// Wait until neither rank owes a refresh and no due cycle is near
task automatic take_wait_paid(longint unsigned limit);
  longint unsigned deadline = cycle + limit;
  while (cycle < deadline &&
         (take_window[0] || take_window[1] || take_owed(0, cycle + 1) > 0 ||
          take_owed(1, cycle + 1) > 0 || take_near_due(cycle + 1) ||
          take_near_due(cycle + TAKE_LEAD - 2)))
    @(posedge clk);
  if (cycle >= deadline) fail($sformatf("refreshes still owed %0d cycles after the write clearing REF_SAME_BANK", limit));
endtask

// The owed count of the pin view against STATUS, which also gives the guard of each rank
task automatic take_compare_status(int unsigned rank);
  logic [31:0] status;
  int unsigned paid = take_paid(rank);
  int          expected;
  reg_read(REG_STATUS, status);
  foreach (take_guard[r]) take_guard[r] = status[STATUS_GUARD_R0+r];
  expected = take_owed(rank, cycle);
  if (take_paid(rank) == paid && !take_near_due(cycle) && int'(status[STATUS_OWED_R0+4*rank+:4]) != expected)
    fail($sformatf("STATUS.OWED_R%0d reads %0d in cycle %0d, where the pins give %0d", rank,
                   status[STATUS_OWED_R0+4*rank+:4], cycle, expected));
endtask

// Both ranks run random reads, with most of them on the trial's rank outside bank set 0. In each
// trial the ranks take same-bank mode with nothing owed, and the write that clears REF_SAME_BANK
// goes out after the next refresh falls due, while the rank still owes it with its round
// complete and the pins show a bank of sets 1 to 3 whose ACT becomes legal in W + 3 with a read
// waiting. The hammer guard that the mode changes start makes every ACT post a DRFM, so such a
// bank is mostly one whose tDRFM ends then, and the rank mostly shows a DRFM ahead of the
// refresh and takes all-bank mode in W + 2. A take reaches the case when the rank pays the
// refresh with a REFab and issues no REFsb after the write.
task automatic test_mode_take_act_block();
  bit          traffic_done = 0;
  logic [31:0] ctrl;
  int unsigned chances = 0;

  watchdog_limit = 4_000_000;
  start();
  set_refresh(1, 1, TAKE_POSTPONE);
  reg_read(REG_CTRL, ctrl);
  wait_cycles(20);

  foreach (take_act_recent[r, i]) take_act_recent[r][i] = 0;
  foreach (take_group_act[r, g]) take_group_act[r][g] = 0;
  foreach (take_open[r, b]) begin
    take_open[r][b] = 0;
    take_drfm_owed[r][b] = 0;
    take_ready_at[r][b] = 0;
    take_reads[r][b] = 0;
  end
  foreach (take_refsb[r, s]) take_refsb[r][s] = refsb_since_reset[r][s];
  foreach (take_refab[r]) begin
    take_refab[r] = refab_since_reset[r];
    take_same_bank[r] = 1;
    take_mode_known[r] = 1;
    take_window[r] = 0;
    take_guard[r] = 0;
  end
  take_monitor = 1;

  fork
    begin
      while (!traffic_done) begin
        line_t     line;
        dram_loc_t loc;
        throttle(16);
        line = line_t'(rand32());
        if (take_focus_rank >= 0 && rand_pct(TAKE_FOCUS_PCT)) begin
          loc = line_to_loc(line);
          loc.rank = RANK_W'(take_focus_rank);
          if (loc.bank % BANKS_PER_GROUP == 0) loc.bank = loc.bank + BANK_W'(1 + rand_below(3));
          line = loc_to_line(loc);
        end
        loc = line_to_loc(line);
        take_reads[loc.rank][loc.bank]++;
        read_line(8'(rand_below(64)), line);
      end
    end
    begin
      for (int unsigned trial = 0; trial < TAKE_TRIALS && take_reached < TAKE_HITS; trial++) begin
        int unsigned     rank = trial % RANKS;
        longint unsigned due;
        longint unsigned close;
        bit              chance = 0;

        take_wait_paid(4 * take_interval());
        wait_cycles(20 + rand_below(200));
        take_wait_paid(4 * take_interval());
        take_write_mode(ctrl, 1);

        // The next refresh falls due in the interval that is running
        due = init_cycle + take_interval() * (take_dues_before(cycle + 1) + 1);
        close = due + take_interval() - 8 * TAKE_DUE_MARGIN;
        take_focus_rank = int'(rank);
        while (cycle < due + 2 * TAKE_DUE_MARGIN) @(posedge clk);
        take_compare_status(rank);
        @(posedge clk);
        #1;
        while (cycle < close && take_owed(rank, cycle + 1) == 1 && take_round_done(rank)) begin
          if (take_exact_bank(rank, cycle + 1 + longint'(take_lead)) >= 0) begin
            chance = 1;
            break;
          end
          @(posedge clk);
          #1;
        end
        if (chance) chances++;

        // A control writes the mode it is in and clears it only afterwards
        if (chance && trial % TAKE_CONTROL_EVERY == TAKE_CONTROL_EVERY - 1) begin
          take_control = 1;
          take_write_mode(ctrl, 1);
          take_control = 0;
          wait_cycles(4);
        end
        if (take_near_due(cycle + longint'(take_lead) - 2)) wait_cycles(4 * TAKE_DUE_MARGIN);
        take_write_mode(ctrl, 0);
        take_focus_rank = -1;
      end
      take_wait_paid(4 * take_interval());
      traffic_done = 1;
    end
  join
  wait_host_idle(100_000);
  take_monitor = 0;

  $display("RESULT %s: %0d writes clearing REF_SAME_BANK with a refresh owed, %0d of them a take in W + 2 owing one refresh with the ACT of a bank of sets 1 to 3 first legal in W + 3 (%0d trials found such a bank), %0d ACT to sets 1 to 3 in W + 1 or W + 2, %0d writes near a due cycle unchecked, %0d ACT inside the block; control writes keeping same-bank mode: %0d of %0d predicted ACTs in W + 3 seen",
           test_name, take_windows, take_reached, chances, take_let_through, take_skipped,
           take_errors, take_control_hits, take_controls);
  if (take_errors != 0)
    fail($sformatf("%0d ACT inside the block after a write clearing REF_SAME_BANK, first: %s",
                   take_errors, take_first_error));
  else if (take_reached < TAKE_HITS)
    fail($sformatf("only %0d takes owing one refresh with an ACT first legal in the cycle after, so the stimulus missed its purpose",
                   take_reached));
  else if (take_control_hits == 0)
    fail($sformatf("no ACT came in W + 3 after any of %0d control writes, so the stimulus missed its purpose",
                   take_controls));
endtask
