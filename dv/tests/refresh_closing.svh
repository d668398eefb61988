// Closing hold under a rank-0 read stream, with the postponement bound checked in every cycle

typedef enum int unsigned {
  CLOSING_RD,
  CLOSING_RD_MAINT0,
  CLOSING_WR,
  CLOSING_ALLBANK
} closing_variant_e;

// Timing set, away from the reset values
localparam int unsigned CLOSING_RFC = 100;
localparam int unsigned CLOSING_RFCSB = 25;
localparam int unsigned CLOSING_RFM = 100;
localparam int unsigned CLOSING_DRFM = 100;
localparam int unsigned CLOSING_REFI_RD = 1924;
localparam int unsigned CLOSING_REFI_WR = 1916;
localparam int unsigned CLOSING_REFI_LOW = 1600;
localparam int unsigned CLOSING_REFI_HIGH = 2000;
localparam int unsigned CLOSING_RANK_TURN = 6;
localparam int unsigned CLOSING_MAINT_HIT = 1;
localparam int unsigned CLOSING_WR_AGE = 4095;

// Lowest POSTPONE inside the postponement limit at the seed-1 sets, worked by hand from the
// formula of the interface specification (Programming limits). With tRANK 6 nCK, t_step is
// 78 + 2 x (12 + 4) = 110 nCK, so t_close + t_ref is 3,968 + 100 nCK at MAINT_HIT 1 and
// 2,208 + 100 nCK at MAINT_HIT 0. With tRANK 2 nCK and MAINT_HIT 1 it is 3,712 + 100 nCK.
localparam int unsigned CLOSING_POSTPONE_RD = 3;
localparam int unsigned CLOSING_POSTPONE_MAINT0 = 2;
localparam int unsigned CLOSING_POSTPONE_WR = 2;

// Rank-0 stream
localparam int unsigned CLOSING_BURST_LINES = 64;
localparam int unsigned CLOSING_OUTSTANDING = 12;
localparam int unsigned CLOSING_STREAM_REQUESTERS = 7;
localparam int unsigned CLOSING_RAMP_CYCLES = 16;

// Rank-1 requests, all of requester 7
localparam int unsigned CLOSING_PROBE_DELAY = 200;
localparam int unsigned CLOSING_TICKS_AFTER = 7;
localparam int unsigned CLOSING_RD_BANK = 6;
localparam int unsigned CLOSING_WR_BANK = 1;
localparam int unsigned CLOSING_PAIR_BANK = 13;
localparam int unsigned CLOSING_PAIR_BURSTS = 4;
localparam int unsigned CLOSING_PAIR_LINES = 4;
localparam logic [7:0] CLOSING_PROBE_ID = 8'h87;
localparam logic [7:0] CLOSING_DATA_ID = 8'h0F;

// Closing hold (Scheduling): from the cycle after a closing command is first in its bank
// candidate register to the next column command of its rank, the other rank puts at most one
// column command on the PHY, and one more after each column command of the closing rank. The
// bench opens its window in the first cycle of the block, the candidate stage sees the block a
// cycle later and its register holds the closing command from the cycle after that, so the rule
// counts from the third cycle of the window. We count from the fourth.
localparam int unsigned CLOSING_HOLD_SETTLE = 4;

typedef struct {
  line_t           line;
  int unsigned     lines;
  bit              write;
  logic [7:0]      id;
  longint unsigned handshake;
  longint unsigned act;
  longint unsigned column;
  longint unsigned refresh;
  longint unsigned response;
  logic [1:0]      resp;
  int unsigned     rank0_at_act;
  int unsigned     rank0_at_column;
  longint unsigned window;
  longint unsigned blocked;
  int unsigned     window_rank0;
  int unsigned     window_rank1;
  bit              closing;
  int unsigned     passed;
  int unsigned     allowed;
} closing_probe_t;

bit              closing_watch = 0;
closing_probe_t  closing_probes [$];
int unsigned     closing_stream_sent = 0;
int unsigned     closing_stream_done = 0;
int unsigned     closing_rank0_rds = 0;
int unsigned     closing_rank0_phase0 = 0;
longint unsigned closing_last_act [RANKS][BANKS_PER_RANK];
int unsigned     closing_rank0_at_act [RANKS][BANKS_PER_RANK];
int unsigned     closing_refsb [RANKS];
bit              closing_open [RANKS][BANKS_PER_RANK];
int unsigned     closing_pslverr = 0;
int unsigned     closing_refusals = 0;
longint          closing_owed [RANKS];
int unsigned     closing_open_at_tick = 0;
string           closing_over_text = "";

function automatic void closing_reset();
  closing_probes.delete();
  closing_stream_sent = 0;
  closing_stream_done = 0;
  closing_rank0_rds = 0;
  closing_rank0_phase0 = 0;
  closing_pslverr = 0;
  closing_refusals = 0;
  closing_open_at_tick = 0;
  closing_over_text = "";
  for (int unsigned r = 0; r < RANKS; r++) begin
    closing_owed[r] = u_dram.owed_refreshes(r);
    closing_refsb[r] = 0;
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
      closing_last_act[r][b] = 0;
      closing_rank0_at_act[r][b] = 0;
      closing_open[r][b] = 0;
    end
  end
endfunction

function automatic int closing_probe_of(logic [7:0] id);
  foreach (closing_probes[i]) if (closing_probes[i].id == id) return i;
  return -1;
endfunction

function automatic void closing_address(logic ar, logic aw, logic [7:0] arid, logic [7:0] awid);
  int index;
  if (ar) begin
    index = closing_probe_of(arid);
    if (index >= 0 && !closing_probes[index].write) closing_probes[index].handshake = cycle;
  end
  if (aw) begin
    index = closing_probe_of(awid);
    if (index >= 0 && closing_probes[index].write) closing_probes[index].handshake = cycle;
  end
endfunction

function automatic void closing_response(logic [7:0] id, logic [1:0] resp, bit last);
  int index = closing_probe_of(id);
  if (index < 0) begin
    if (last && id[2:0] < 3'(CLOSING_STREAM_REQUESTERS)) closing_stream_done++;
    return;
  end
  if (resp != RESP_OKAY) closing_probes[index].resp = resp;
  if (last) closing_probes[index].response = cycle;
endfunction

function automatic void closing_row_command(cmd_e command, int unsigned rank, int unsigned bank);
  case (command)
    CMD_ACT: begin
      closing_open[rank][bank] = 1;
      closing_last_act[rank][bank] = cycle;
      closing_rank0_at_act[rank][bank] = closing_rank0_rds;
    end
    CMD_PRE: closing_open[rank][bank] = 0;
    CMD_REFAB, CMD_REFSB: begin
      if (command == CMD_REFSB) closing_refsb[rank]++;
      foreach (closing_probes[i]) begin
        dram_loc_t loc = line_to_loc(closing_probes[i].line);
        if (rank == loc.rank && closing_probes[i].column != 0 && closing_probes[i].refresh == 0 &&
            (command == CMD_REFAB || bank % BANKS_PER_GROUP == loc.bank % BANKS_PER_GROUP))
          closing_probes[i].refresh = cycle;
      end
    end
    default: ;
  endcase
endfunction

function automatic void closing_column_command(cmd_e command, int unsigned rank, int unsigned bank,
                                              int unsigned col, bit ap, int unsigned phase);
  if (!(command inside {CMD_RD, CMD_WR})) return;
  if (ap) closing_open[rank][bank] = 0;
  if (rank == 0 && command == CMD_RD) begin
    closing_rank0_rds++;
    if (phase == 0) closing_rank0_phase0++;
  end
  foreach (closing_probes[i]) begin
    dram_loc_t loc = line_to_loc(closing_probes[i].line);
    bit        own = rank == loc.rank && bank == loc.bank && col == loc.col;
    if (closing_probes[i].handshake == 0 || closing_probes[i].column != 0) continue;
    if (closing_probes[i].window != 0 && cycle >= closing_probes[i].window + CLOSING_HOLD_SETTLE && !own) begin
      if (rank == 0) closing_probes[i].window_rank0++;
      else closing_probes[i].window_rank1++;
    end
    if (own) begin
      closing_probes[i].column = cycle;
      closing_probes[i].act = closing_last_act[rank][bank];
      closing_probes[i].rank0_at_act = closing_rank0_at_act[rank][bank];
      closing_probes[i].rank0_at_column = closing_rank0_rds;
      if (closing_probes[i].window != 0) begin
        closing_probes[i].closing = 1;
        closing_probes[i].blocked = closing_probes[i].window;
        closing_probes[i].passed = closing_probes[i].window_rank0;
        closing_probes[i].allowed = closing_probes[i].window_rank1 + 1;
      end
    end
  end
endfunction

// ACTs of a rank-1 bank set blocked by refresh, from the owed count of the DRAM model and the
// REFsb that the rank has issued (Refresh and Scheduling in the interface specification)
function automatic bit closing_blocked(int unsigned rank, int unsigned set);
  longint owed = u_dram.owed_refreshes(rank);
  if (owed < 1) return 0;
  if (!ref_same_bank || owed >= 2 || ref_postpone == 0) return 1;
  return closing_refsb[rank] % BANKS_PER_GROUP == set;
endfunction

// A window runs while the request's bank is open and blocked and its first column command has
// not issued. It closes when the bank closes or the block ends, and its counts start again.
function automatic void closing_windows();
  foreach (closing_probes[i]) begin
    dram_loc_t loc = line_to_loc(closing_probes[i].line);
    bit        waiting = closing_probes[i].handshake != 0 && closing_probes[i].column == 0 &&
                         closing_open[loc.rank][loc.bank] &&
                         closing_blocked(loc.rank, loc.bank % BANKS_PER_GROUP);
    if (!waiting) begin
      closing_probes[i].window = 0;
      closing_probes[i].window_rank0 = 0;
      closing_probes[i].window_rank1 = 0;
    end else if (closing_probes[i].window == 0) begin
      closing_probes[i].window = cycle;
    end
  end
endfunction

// Handshakes, responses and PHY commands in the cycle they are sampled
always @(posedge clk) begin : closing_monitor
  if (closing_watch && rst_n === 1'b1) begin
    if (psel && penable && pready && pwrite && pslverr) closing_pslverr++;
    closing_address(s_axi_arvalid && s_axi_arready, s_axi_awvalid && s_axi_awready, s_axi_arid,
                    s_axi_awid);
    if (s_axi_rvalid && s_axi_rready) closing_response(s_axi_rid, s_axi_rresp, s_axi_rlast);
    if (s_axi_bvalid && s_axi_bready) closing_response(s_axi_bid, s_axi_bresp, 1);
    if (phy_cmd0_valid === 1'b1) closing_row_command(cmd_e'(phy_cmd0_cmd), phy_cmd0_rank, phy_cmd0_bank);
    if (phy_cmd1_valid === 1'b1)
      closing_column_command(cmd_e'(phy_cmd1_cmd), phy_cmd1_rank, phy_cmd1_bank, phy_cmd1_col,
                             phy_cmd1_ap, phy_cmd1_phase);
  end
end

// Owed counts of the DRAM model, judged in every cycle. At the falling edge the model has taken
// every command up to the last rising edge.
function automatic void closing_check_owed();
  for (int unsigned r = 0; r < RANKS; r++) begin
    longint owed = u_dram.owed_refreshes(r);
    if (owed > longint'(ref_postpone) + 1 && closing_over_text == "") begin
      closing_over_text = $sformatf("rank %0d owes %0d refreshes in cycle %0d, POSTPONE + 1 is %0d",
                                    r, owed, cycle, ref_postpone + 1);
      $display("[%0d] closing: %s", cycle, closing_over_text);
    end
    if (r == 1 && owed > closing_owed[r]) begin
      int unsigned open_banks = 0;
      for (int unsigned b = 0; b < BANKS_PER_RANK; b++) open_banks += closing_open[1][b];
      if (open_banks > closing_open_at_tick) closing_open_at_tick = open_banks;
    end
    closing_owed[r] = owed;
  end
endfunction

always @(negedge clk) begin : closing_owed_check
  if (closing_watch && rst_n === 1'b1) begin
    closing_check_owed();
    closing_windows();
    if (closing_over_text != "") fail(closing_over_text);
  end
end

// Lowest POSTPONE inside the postponement limit, or 16 if none is
function automatic int unsigned closing_least_postpone(timing_t t, int unsigned hits, bit same_bank);
  for (int unsigned postpone = 0; postpone < 16; postpone++)
    if (limit_postpone_ok(t, postpone, hits, same_bank)) return postpone;
  return 16;
endfunction

// 64-line reads of rank 0. Burst n goes to bank group n mod 8. Each group starts at its own bank
// and moves on by one bank with each burst to it, so the bursts in flight cover all four bank
// sets and a same-bank refresh of rank 0 closes about a quarter of them. The first twelve go out
// CLOSING_RAMP_CYCLES apart, because bursts sent together stay in step, end together and leave a
// gap in the rank-0 RDs while the next twelve open their rows.
task automatic closing_stream();
  int unsigned n = 0;
  while (!bound_stop) begin
    if (closing_stream_sent - closing_stream_done < CLOSING_OUTSTANDING) begin
      int unsigned group = n % BANK_GROUPS;
      int unsigned bank = group * BANKS_PER_GROUP + (group + n / BANK_GROUPS) % BANKS_PER_GROUP;
      line_t       line = make_line(0, bank, rand_below(1 << ROW_W), 0);
      logic [7:0]  id = 8'(8 * ((n / CLOSING_STREAM_REQUESTERS) % 16) + n % CLOSING_STREAM_REQUESTERS);
      u_axi.read(id, line_addr(line), 8'(CLOSING_BURST_LINES - 1));
      closing_stream_sent++;
      n++;
      if (n < CLOSING_OUTSTANDING) wait_cycles(CLOSING_RAMP_CYCLES);
    end else begin
      @(posedge clk);
    end
  end
endtask

function automatic closing_probe_t closing_new_probe(line_t line, int unsigned lines, bit write,
                                                    int unsigned index);
  closing_probe_t probe;
  probe.line = line;
  probe.lines = lines;
  probe.write = write;
  probe.id = CLOSING_PROBE_ID + 8'(8 * index);
  probe.handshake = 0;
  probe.act = 0;
  probe.column = 0;
  probe.refresh = 0;
  probe.response = 0;
  probe.resp = RESP_OKAY;
  probe.rank0_at_act = 0;
  probe.rank0_at_column = 0;
  probe.window = 0;
  probe.blocked = 0;
  probe.window_rank0 = 0;
  probe.window_rank1 = 0;
  probe.closing = 0;
  probe.passed = 0;
  probe.allowed = 0;
  return probe;
endfunction

// Rank-1 requests: one read or write, or for all-bank mode short reads to two banks of
// different bank groups. Banks are fixed on seed 1 and drawn on other seeds.
function automatic void closing_make_probes(closing_variant_e variant);
  int unsigned first = (variant == CLOSING_WR) ? CLOSING_WR_BANK : CLOSING_RD_BANK;
  int unsigned second = CLOSING_PAIR_BANK;
  int unsigned row = rand_below(1 << ROW_W);
  if (seed != 1) begin
    first = rand_below(BANKS_PER_RANK);
    do second = rand_below(BANKS_PER_RANK); while (second / BANKS_PER_GROUP == first / BANKS_PER_GROUP);
  end
  closing_probes.delete();
  if (variant == CLOSING_ALLBANK) begin
    for (int unsigned i = 0; i < CLOSING_PAIR_BURSTS; i++)
      closing_probes.push_back(closing_new_probe(
          make_line(1, (i % 2 == 0) ? first : second, row, (i / 2) * CLOSING_PAIR_LINES),
          CLOSING_PAIR_LINES, 0, i));
  end else begin
    closing_probes.push_back(closing_new_probe(make_line(1, first, row, 0), 1, variant == CLOSING_WR, 0));
  end
endfunction

task automatic closing_send_probes();
  foreach (closing_probes[i]) begin
    if (closing_probes[i].write) write_line(closing_probes[i].id, closing_probes[i].line, random_data());
    else u_axi.read(closing_probes[i].id, line_addr(closing_probes[i].line), 8'(closing_probes[i].lines - 1));
  end
endtask

function automatic string closing_probe_text(closing_probe_t probe);
  dram_loc_t loc = line_to_loc(probe.line);
  string     kind = "read";
  string     address = "AR";
  string     column = "RD";
  string     response = "RLAST";
  string     hold = "not blocked while it waited";
  if (probe.write) begin
    kind = "write";
    address = "AW";
    column = "WR";
    response = "B";
  end
  if (probe.closing)
    hold = $sformatf("blocked from %0d, then %0d rank-0 column commands before it (closing hold allows %0d)",
                     probe.blocked, probe.passed, probe.allowed);
  return $sformatf("%s of %0d line(s) to rank 1 bank %0d (group %0d, set %0d): %s handshake %0d, ACT %0d, first %s %0d, %s %0d, next refresh of its bank %0d, %0d rank-0 RDs between its ACT and its %s, %s",
                   kind, probe.lines, loc.bank, loc.bank / BANKS_PER_GROUP, loc.bank % BANKS_PER_GROUP,
                   address, probe.handshake, probe.act, column, probe.column, response, probe.response,
                   probe.refresh, probe.rank0_at_column - probe.rank0_at_act, column, hold);
endfunction

function automatic longint unsigned closing_after(longint unsigned later, longint unsigned earlier);
  return (later > earlier) ? later - earlier : 0;
endfunction

task automatic test_refresh_closing(string name);
  closing_variant_e variant;
  timing_t          timing = TIMING_DEFAULT;
  commit_run_t      run;
  bit               same_bank;
  int unsigned      hits;
  int unsigned      postpone;
  int unsigned      expected_postpone;
  logic [31:0]      word;
  longint unsigned  stream_begin;
  longint unsigned  stream_end;
  int unsigned      rank0_in_window;
  longint unsigned  latency_most = 0;
  string            mode;
  string            wait_text;

  case (name)
    "refresh_closing_rd_maint0": variant = CLOSING_RD_MAINT0;
    "refresh_closing_wr": variant = CLOSING_WR;
    "refresh_closing_allbank": variant = CLOSING_ALLBANK;
    default: variant = CLOSING_RD;
  endcase
  same_bank = (variant != CLOSING_ALLBANK);
  hits = (variant == CLOSING_RD_MAINT0) ? 0 : CLOSING_MAINT_HIT;

  // Timing set
  timing.rfc = 12'(CLOSING_RFC);
  timing.rfcsb = 12'(CLOSING_RFCSB);
  timing.rfm = 12'(CLOSING_RFM);
  timing.drfm = 12'(CLOSING_DRFM);
  timing.refi = 16'((variant == CLOSING_WR) ? CLOSING_REFI_WR : CLOSING_REFI_RD);
  if (variant != CLOSING_WR) timing.rank_turn = 8'(CLOSING_RANK_TURN);
  if (seed != 1) timing.refi = 16'(CLOSING_REFI_LOW + rand_below(CLOSING_REFI_HIGH - CLOSING_REFI_LOW + 1));
  postpone = closing_least_postpone(timing, hits, same_bank);
  $display("%s: %s", name, limit_text(timing, postpone, hits, same_bank));
  if (postpone > 15 || !limit_commit_ok(timing)) begin
    fail("bench fault, the set lies outside the limits at every POSTPONE");
    return;
  end
  expected_postpone = (variant == CLOSING_RD_MAINT0) ? CLOSING_POSTPONE_MAINT0 :
                      (variant == CLOSING_WR) ? CLOSING_POSTPONE_WR : CLOSING_POSTPONE_RD;
  if (seed == 1 && postpone != expected_postpone) begin
    fail($sformatf("bench fault, the limit functions give POSTPONE %0d, worked by hand %0d", postpone,
                   expected_postpone));
    return;
  end
  watchdog_limit = 2 * TIMING_DEFAULT.refi / NCK_PER_CYCLE +
                   (CLOSING_TICKS_AFTER + 8) * timing.refi / NCK_PER_CYCLE + 60_000;

  // Power-up with SCHED_ENABLE set, and every write from here on watched for PSLVERR
  start();
  closing_reset();
  closing_make_probes(variant);
  bound_reset_counts();
  bound_monitor = 1;
  closing_watch = 1;

  if (variant == CLOSING_WR) begin
    reg_read(REG_SCHED_WM, word);
    word[27:16] = 12'(CLOSING_WR_AGE);
    reg_write_taken(REG_SCHED_WM, word, "SCHED_WM.WR_AGE_LIMIT");
  end
  set_maint_hit(hits);
  for (int unsigned i = 0; i < TIMING_REGS; i++)
    reg_write_taken(REG_T_BASE + 12'(4 * i), timing_word(timing, 12'(4 * i)), "shadow set");
  commit_checked(timing, run, 100_000, 0);
  $display("%s: commit %s", name, commit_run_text(run));
  if (run.late) fail($sformatf("COMMIT did not read 0 within T_commit: %s", commit_run_text(run)));
  for (int unsigned i = 0; i < TIMING_REGS; i++) begin
    logic [11:0] index = 12'(4 * i);
    reg_expect(REG_A_BASE + index, timing_word(timing, index), timing_mask(index), {name, ": active set"});
  end

  // Lowest POSTPONE for the active set, after a refused write of one below it
  if (postpone > 0) begin
    limit_expect_refused(REG_REF_CFG, postpone - 1, 4'hF,
                         $sformatf("%s: POSTPONE %0d below the limit", name, postpone - 1));
    closing_refusals++;
  end
  reg_write_taken(REG_REF_CFG, postpone, "REF_CFG.POSTPONE");
  ref_postpone = postpone;
  if (same_bank) begin
    reg_read(REG_CTRL, word);
    word[CTRL_REF_SAME_BANK] = 1'b1;
    reg_write_taken(REG_CTRL, word, "CTRL.REF_SAME_BANK");
  end
  ref_same_bank = same_bank;
  u_dram.set_refresh(1, same_bank, postpone);

  // Known data in the lines that rank 1 reads
  foreach (closing_probes[i])
    if (!closing_probes[i].write)
      for (int unsigned l = 0; l < closing_probes[i].lines; l++)
        write_line(CLOSING_DATA_ID, closing_probes[i].line + line_t'(l), random_data());
  wait_host_idle();

  stream_begin = cycle;
  bound_stop = 0;
  fork
    closing_stream();
    bound_poll_status();
    begin
      int unsigned first;
      wait_cycles(CLOSING_PROBE_DELAY);
      closing_send_probes();
      while (closing_probes[0].handshake == 0) @(posedge clk);
      first = bound_ticks;
      while (bound_ticks < first + CLOSING_TICKS_AFTER) bound_wait_tick();
      bound_stop = 1;
    end
  join
  stream_end = cycle;
  rank0_in_window = closing_rank0_rds;
  wait_quiet(100_000);

  // The written line read back under another ID, so that the scoreboard checks it
  if (variant == CLOSING_WR) begin
    read_line(CLOSING_DATA_ID, closing_probes[0].line);
    wait_quiet();
  end
  wait_host_idle();
  closing_watch = 0;
  bound_monitor = 0;

  foreach (closing_probes[i]) begin
    longint unsigned latency = closing_after(closing_probes[i].response, closing_probes[i].handshake);
    if (latency > latency_most) latency_most = latency;
    $display("%s: %s", name, closing_probe_text(closing_probes[i]));
  end
  mode = same_bank ? "same-bank mode" : "all-bank mode";
  if (variant == CLOSING_WR)
    wait_text = $sformatf("write B %0d cycles and WR %0d cycles after its AW handshake", latency_most,
                          closing_after(closing_probes[0].column, closing_probes[0].handshake));
  else
    wait_text = $sformatf("read latency %0d cycles (the longest of %0d), first RD %0d cycles after its AR handshake",
                          latency_most, closing_probes.size(),
                          closing_after(closing_probes[0].column, closing_probes[0].handshake));
  $display(
      "RESULT %s: %s, tREFI %0d nCK, tRANK %0d nCK, POSTPONE %0d, MAINT_HIT %0d; rank-1 %s; most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads; %0d ticks, %0d rank-0 RDs in %0d stream cycles (%0d at phase 0), %0d and %0d ACT; at most %0d rank-1 banks open at a tick; %0d cycles in all",
      name, mode, timing.refi, timing.rank_turn, postpone, hits, wait_text, bound_most[0], bound_most[1],
      bound_status_most[0], bound_status_most[1], bound_status_reads, bound_ticks, rank0_in_window,
      stream_end - stream_begin, closing_rank0_phase0, bound_acts[0], bound_acts[1], closing_open_at_tick,
      cycle);

  // Bound, refused writes and responses
  bound_check_most(name);
  if (closing_pslverr != closing_refusals)
    fail($sformatf("%0d writes got PSLVERR, %0d expected", closing_pslverr, closing_refusals));
  foreach (closing_probes[i]) begin
    if (closing_probes[i].response == 0) fail($sformatf("no response to rank-1 request %0d", i));
    else if (closing_probes[i].resp != RESP_OKAY)
      fail($sformatf("rank-1 request %0d answered with response %0d", i, closing_probes[i].resp));
    if (closing_probes[i].column == 0 || closing_probes[i].column > stream_end)
      fail($sformatf("rank-1 request %0d took no column command while the stream ran: %s", i,
                     closing_probe_text(closing_probes[i])));
    if (closing_probes[i].closing && closing_probes[i].passed > closing_probes[i].allowed)
      fail($sformatf("closing hold: rank-1 request %0d waited for %0d rank-0 column commands after its bank was blocked, at most %0d allowed: %s",
                     i, closing_probes[i].passed, closing_probes[i].allowed,
                     closing_probe_text(closing_probes[i])));
  end
  if (!closing_probes[0].closing)
    fail($sformatf("the first rank-1 request was not blocked while it waited, so the stimulus missed its purpose: %s",
                   closing_probe_text(closing_probes[0])));
  if (variant == CLOSING_WR && closing_after(closing_probes[0].column, closing_probes[0].handshake) >= CLOSING_WR_AGE)
    fail($sformatf("the WR issued %0d cycles after its AW handshake, not below WR_AGE_LIMIT %0d",
                   closing_after(closing_probes[0].column, closing_probes[0].handshake), CLOSING_WR_AGE));

  // Purpose
  if (variant == CLOSING_ALLBANK && closing_open_at_tick < 2)
    fail($sformatf("at most %0d rank-1 banks open when a refresh fell due, so the stimulus missed its purpose",
                   closing_open_at_tick));
  check_backdoor();
endtask
