// Controller resets with the DRAM initialized: recovery, post-reset returns and in-flight writes

// Reset with rows open, a REFab in progress and RDs in flight, then recovery is checked. Both
// ranks fall due for refresh in the same cycle, so with traffic on both the REFabs issue close
// together and rows are rarely open in between. We therefore stop requests to one rank, the quiet
// rank, a while before its next refresh falls due and keep reads and writes going to the other.
// The quiet rank then takes its REFab, and when rows of the busy rank are still open and its RDs
// are in flight, the monitor resets the controller in the cycle after that REFab.
//
// The refresh of the busy rank falls due in the same cycle and blocks its ACTs, so its rows
// would all close within a few cycles. HIT_LIMIT is therefore written with the largest MAINT_HIT
// that the postponement limit accepts at the default set and POSTPONE (21), which lets a blocked
// row take a whole burst of hits. In the quiet time the busy rank takes bursts of 16 reads along
// its hot rows, so that an open row keeps its queued hits past the due cycle.
//
// Each round starts from a power-up reset, because the warm reset of the round before starts
// the hammer guard. Under the guard every ACT is followed by a DRFM, and a REFab must wait tDRFM
// (144 cycles at the default set) after the last DRFM of its rank, so the REFab of the quiet
// rank came 67 to 169 cycles after the due cycle, by when the busy rank had closed every row
// for its own refresh.
localparam int unsigned RESET_QUIET_LEAD = 600;
localparam int unsigned RESET_BURST_LINES = 16;
localparam int unsigned RESET_TICK_WAIT = 300;
localparam int unsigned RESET_TICK_TRIES = 6;
localparam int unsigned RESET_MID_CYCLES = WRDATA_DELAY + 2;
localparam int unsigned RESET_RD_LATENCY = 40;

line_t reset_hot_lines[RANKS][$];
longint unsigned reset_refab_delay[$];

// MAINT_HIT as high as the postponement limit allows at the active set, with the write taken
// and read back
task automatic reset_raise_maint_hit(string what);
  int          most = limit_most_hits(timing_active, ref_postpone, ref_same_bank);
  logic [31:0] hit_limit;
  if (most < int'(RESET_BURST_LINES)) begin
    fail($sformatf("%s: the postponement limit allows MAINT_HIT %0d at most, below a burst of %0d hits (%s)",
                   what, most, RESET_BURST_LINES,
                   limit_text(timing_active, ref_postpone, most, ref_same_bank)));
    return;
  end
  set_maint_hit(most);
  reg_read(REG_HIT_LIMIT, hit_limit);
  if (hit_limit[HIT_LIMIT_MAINT_HIT+:8] != 8'(most) ||
      hit_limit[HIT_LIMIT_ROW_HIT+:8] != HIT_LIMIT_RESET[HIT_LIMIT_ROW_HIT+:8])
    fail($sformatf("%s: HIT_LIMIT reads 0x%08h after a write of MAINT_HIT %0d", what, hit_limit,
                   most));
endtask

// Cycle in which the controller's next refresh falls due after a given cycle. The timers start
// at the rise of phy_init_done, or at the end of reset when it is already high.
function automatic longint unsigned next_refresh_due(longint unsigned after);
  longint unsigned origin = (init_cycle > reset_end_cycle) ? init_cycle : reset_end_cycle;
  longint unsigned interval = longint'(timing_active.refi) / NCK_PER_CYCLE;
  return origin + interval * ((after - origin) / interval + 1);
endfunction

task automatic reset_mid_refresh(int unsigned round);
  bit              is_open      [RANKS][BANKS_PER_RANK];
  int unsigned     seen = 0;
  longint unsigned refab_cycle = 0;
  longint unsigned last_rd_cycle = 0;
  int unsigned     quiet_rank = round % RANKS;
  int unsigned     busy_rank = 1 - quiet_rank;
  int unsigned     busy_open = 0;
  longint unsigned due = 0;
  bit              quiet = 0;
  record_t         records      [$];
  bit              stop = 0;
  int unsigned     lead = RESET_QUIET_LEAD;
  logic [31:0]     status;

  reg_read(REG_STATUS, status);
  if (status[STATUS_GUARD_R0+quiet_rank])
    fail($sformatf("reset %0d: hammer guard of rank %0d on after a power-up reset", round, quiet_rank));
  $display("[%0d] reset %0d: quiet rank %0d, quiet time %0d cycles ahead of the refresh", cycle,
           round, quiet_rank, lead);
  foreach (is_open[r, b]) is_open[r][b] = 0;
  cmd_log.delete();
  log_enable = 1;

  fork
    // Single-line reads and writes, 70% to the hot rows of each rank. The quiet rank takes reads
    // only, so that no write of it waits in the queue to issue in its quiet time.
    begin
      while (!stop) begin
        int unsigned rank = quiet ? busy_rank : rand_below(RANKS);
        bit write = (rank == busy_rank) && rand_pct(30);
        line_t line;
        throttle(12);
        if (stop) break;
        if (quiet && rand_pct(50)) begin
          dram_loc_t loc = line_to_loc(reset_hot_lines[rank][rand_below(reset_hot_lines[rank].size())]);
          loc.col = COL_W'(RESET_BURST_LINES * rand_below(128 / RESET_BURST_LINES));
          u_axi.read(8'h29 + 8'(rand_below(4)), line_addr(loc_to_line(loc)),
                     8'(RESET_BURST_LINES - 1));
          continue;
        end
        if (rand_pct(70)) begin
          line = reset_hot_lines[rank][rand_below(reset_hot_lines[rank].size())];
        end else begin
          do line = line_t'(rand32()); while (line_to_loc(line).rank != rank);
        end
        if (write) write_line(8'h11 + 8'(rand_below(4)), line, random_data());
        else read_line(8'h21 + 8'(rand_below(8)), line);
        if (rand_pct(20)) wait_cycles(rand_below(4));
      end
    end

    // The quiet time starts RESET_QUIET_LEAD cycles before a refresh falls due. The reset is
    // taken in the cycle after a REFab of the quiet rank, with a bank of the busy rank open and
    // a RD whose data is due after the reset has ended. This branch resets the controller
    // itself, because the traffic branch can wait in throttle() for many cycles before it sees
    // stop, and by then the data of that RD has come back.
    begin
      for (int unsigned attempt = 0; attempt < RESET_TICK_TRIES && !stop; attempt++) begin
        due = next_refresh_due(cycle + lead);
        while (cycle + lead < due) @(posedge clk);
        quiet = 1;
        $display("[%0d] reset %0d: quiet time for refresh due in cycle %0d, %0d read beats of rank %0d outstanding",
                 cycle, round, due, model.outstanding_beats_of_rank(quiet_rank), quiet_rank);
        while (!stop && cycle < due + RESET_TICK_WAIT) begin
          @(posedge clk);
          #1;
          while (seen < cmd_log.size()) begin
            cmd_entry_t entry = cmd_log[seen++];
            case (entry.cmd)
              CMD_ACT: is_open[entry.rank][entry.bank] = 1;
              CMD_PRE: is_open[entry.rank][entry.bank] = 0;
              CMD_RD, CMD_WR: begin
                if (entry.ap) is_open[entry.rank][entry.bank] = 0;
                if (entry.cmd == CMD_RD) last_rd_cycle = entry.cycle;
              end
              CMD_REFAB: begin
                if (entry.rank == quiet_rank && entry.cycle + 1 >= due) begin
                  refab_cycle = entry.cycle;
                  reset_refab_delay.push_back(entry.cycle - due);
                  $display("[%0d] reset %0d: REFab of quiet rank %0d %0d cycles after its refresh fell due in cycle %0d",
                           cycle, round, quiet_rank, entry.cycle - due, due);
                end else if (entry.rank == busy_rank && entry.cycle + 1 >= due) begin
                  $display("[%0d] reset %0d: REFab of busy rank %0d %0d cycles after its refresh fell due in cycle %0d",
                           cycle, round, busy_rank, entry.cycle - due, due);
                end
              end
              default: ;
            endcase
          end
          busy_open = 0;
          for (int unsigned b = 0; b < BANKS_PER_RANK; b++) if (is_open[busy_rank][b]) busy_open++;
          if (refab_cycle != 0 && busy_open != 0 &&
              last_rd_cycle + rd_latency > cycle + RESET_MID_CYCLES + 4)
            stop = 1;
          else if (refab_cycle != 0) begin
            $display("[%0d] reset %0d: REFab of rank %0d in cycle %0d with %0d banks of rank %0d open and the last RD in cycle %0d",
                     cycle, round, quiet_rank, refab_cycle, busy_open, busy_rank, last_rd_cycle);
            refab_cycle = 0;
          end
        end
        quiet = 0;
        $display("[%0d] reset %0d: refresh due in cycle %0d, %s", cycle, round, due,
                 stop ? "stimulus reached" : "stimulus missed, next refresh");
      end
      if (!stop) begin
        fail($sformatf(
             "no REFab of rank %0d with rows of rank %0d open and a RD in flight at %0d refreshes",
             quiet_rank,
             busy_rank,
             RESET_TICK_TRIES
             ));
        stop = 1;
      end

      // Reads issued just before the reset return after it, because the trained latency is
      // longer than the reset
      log_enable = 0;
      $display("[%0d] reset %0d: REFab of rank %0d in cycle %0d, %0d banks of rank %0d open, last RD in %0d, data due in %0d",
               cycle, round, quiet_rank, refab_cycle, busy_open, busy_rank, last_rd_cycle,
               last_rd_cycle + rd_latency);
      reset_dut(RESET_MID_CYCLES);
    end
  join

  // Requests wait in the queues until software has restored the registers
  for (int unsigned i = 0; i < 16; i++) begin
    line_t line = line_t'(rand32());
    write_line(8'h31, line, random_data());
    read_line(8'h32, line);
  end
  wait_recovered();
  wait_cycles(200);

  // Every bank took its recovery PRE, and the returns of RDs issued before reset were dropped
  // quietly
  foreach (bank_precharged[r, b])
  if (!bank_precharged[r][b])
    fail($sformatf("STATUS.RECOVERY cleared with no PRE to rank %0d bank %0d", r, b));
  if (post_reset_returns == 0) fail("no read data arrived after the reset, stimulus missed");
  reg_expect(REG_CNT_POST_RESET, post_reset_returns, 32'hFFFF_FFFF, "CNT_POST_RESET");
  reg_expect(REG_CNT_PHY_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_PHY_ERR after post-reset returns");
  reg_expect(REG_INT_STATUS, 32'h0, 32'h1 << IRQ_PHY_ERR, "IRQ_PHY_ERR after post-reset returns");
  pop_records(records);
  if (count_records(records, EV_PHY_STRAY) + count_records(records, EV_PHY_LOST) != 0)
    fail("post-reset returns were recorded as PHY errors");
  $display("RESULT reset_recovery round %0d: %0d post-reset returns, first ACT in cycles %0d and %0d, reset ended in %0d",
           round, post_reset_returns, first_act_cycle[0], first_act_cycle[1], reset_end_cycle);

  restore_after_reset();
  reset_raise_maint_hit($sformatf("reset %0d, after recovery", round));
  wait_quiet();
endtask

// A WR issues and rst_n is sampled low at the next edge: its data still reaches the PHY
task automatic reset_after_wr();
  line_t           line = make_line(1, 13, 777, 21);
  dram_loc_t       loc = line_to_loc(line);
  data_t           old_data = random_data();
  data_t           new_data = random_data();
  data_t           stored;
  int unsigned     commands_before;
  int unsigned     beats_before;

  write_line(8'h41, line, old_data);
  wait_host_idle();
  commands_before = wr_commands;
  beats_before = wr_data_beats;

  reset_on_wr_loc = loc;
  reset_on_wr_armed = 1;
  write_line(8'h42, line, new_data);
  while (rst_n) @(posedge clk);
  $display("[%0d] reset after the WR of cycle %0d", cycle, reset_on_wr_cycle);
  @(posedge clk);
  #1;
  u_axi.flush();
  model.reset();
  while (!rst_n) @(posedge clk);
  wait_cycles(WRDATA_DELAY + 2);

  if (wr_data_beats - beats_before != wr_commands - commands_before)
    fail($sformatf(
         "%0d WRs and %0d write-data beats around a reset one cycle after a WR",
         wr_commands - commands_before,
         wr_data_beats - beats_before
         ));

  // The line holds the write or the old data, never a clean line of other data
  stored = raw_to_data(u_dram.peek(loc.rank, loc.bank, loc.row, loc.col));
  if (stored == new_data) $display("RESULT reset_after_wr: the line holds the new write");
  else if (stored == old_data) $display("RESULT reset_after_wr: the line holds the old data");
  else fail("the line written one cycle before reset holds neither the write nor the old data");

  wait_recovered();
  restore_after_reset();
  model.preload(line, stored);
  read_line(8'h43, line);
  wait_quiet();
endtask

// Power-up start with the PHY trained to RESET_RD_LATENCY. We lower phy_init_done with the reset
// request ourselves instead of clearing dut_started, because the bench counts the commands on the
// PHY at the first edge of a reset only once the controller has started, and a WR there still
// gets its data beat.
task automatic reset_power_up();
  fork
    reset_dut();
    begin
      @(posedge clk);
      phy_init_done <= 1'b0;
    end
  join
  enable_scheduling();
  set_rd_latency(RESET_RD_LATENCY);
  init_phy();
  wait_recovered();
endtask

task automatic test_reset_recovery();
  watchdog_limit = 150_000;
  recovery_cold_check = 1;
  reset_power_up();
  foreach (reset_hot_lines[rank]) begin
    reset_hot_lines[rank].delete();
    for (int unsigned r = 0; r < 3; r++) begin
      int unsigned bank = rand_below(BANKS_PER_RANK);
      int unsigned row = rand_below(65536);
      for (int unsigned col = 0; col < 8; col++)
        reset_hot_lines[rank].push_back(make_line(rank, bank, row, col * 5));
    end
  end
  make_hot_set(6, 8);
  u_axi.r_ready_pct = 80;
  reset_raise_maint_hit("power-up");
  reset_refab_delay.delete();

  for (int unsigned round = 0; round < 2; round++) begin
    if (round != 0) begin
      reset_power_up();
      reset_raise_maint_hit($sformatf("power-up before reset %0d", round));
    end
    reset_mid_refresh(round);
  end
  reset_after_wr();

  u_axi.r_ready_pct = 100;
  foreach (hot_lines[i]) write_line(8'h51, hot_lines[i], random_data());
  foreach (hot_lines[i]) read_line(8'h52, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
  if (wr_data_beats != wr_commands)
    fail($sformatf("%0d WR commands and %0d write-data beats", wr_commands, wr_data_beats));
  begin
    string delays = "";
    foreach (reset_refab_delay[i]) delays = {delays, $sformatf(" %0d", reset_refab_delay[i])};
    $display("RESULT reset_recovery: REFab of the quiet rank after its refresh fell due, in cycles:%s (tREFI %0d nCK, MAINT_HIT %0d)",
             delays, timing_active.refi, maint_hit);
  end
endtask
