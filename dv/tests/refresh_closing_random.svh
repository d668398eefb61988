// Closing hold at sets just inside the postponement limit: owed refreshes, data and rank progress

localparam int unsigned CLOSING_STREAM_LINES = 64;
localparam int unsigned CLOSING_WRITE_LINES = 16;
localparam int unsigned CLOSING_LANES = 2;
localparam int unsigned CLOSING_LANE_BURSTS = 2;
localparam int unsigned CLOSING_WRITE_BURSTS = 6;
localparam int unsigned CLOSING_HOT_ROWS = 8;
localparam int unsigned CLOSING_HOT_PER_ROW = 4;
localparam int unsigned CLOSING_RANDOM_TICKS = 40;
localparam int unsigned CLOSING_BOTH_TICKS = 120;
localparam int unsigned CLOSING_GUARD_TICKS = 200;
localparam int unsigned CLOSING_WARMUP_READS = 200;
localparam int unsigned CLOSING_TAKE_CYCLES = 20;
localparam int unsigned CLOSING_PIPELINE = 8;
localparam int unsigned CLOSING_GAP_SLACK = 16;
localparam int unsigned CLOSING_WINDOW_LOG2 = 5;
localparam int unsigned CLOSING_POST_LEVEL = 504;

// One requester keeps at most 16 lines in flight, all from its oldest burst, so a rank streams
// on two requesters (lanes) to keep two banks busy. Rank r streams as requesters 1 + 3r and
// 2 + 3r and sends its sparse requests as requester 3 + 3r, so the scoreboard's latency per
// requester is also a latency per rank.
function automatic int unsigned closing_stream_req(int unsigned rank, int unsigned lane);
  return 1 + 3 * rank + lane;
endfunction

function automatic int unsigned closing_sparse_req(int unsigned rank);
  return 3 + 3 * rank;
endfunction

function automatic string closing_mode_text(bit same_bank);
  if (same_bank) return "same-bank";
  return "all-bank";
endfunction

// Progress monitor. A rank's reads are pending from their AR handshake to their RD on the PHY,
// which is exact while only reads run (no forwarded read, no merge read). The gap is the number
// of cycles since the rank's last RD in which it had reads pending and was not refreshing. A
// refresh takes the rank from its REFab or REFsb until tRFC or tRFCsb has passed and an ACT and
// tRCD could follow.
bit              random_watch = 0;
int unsigned     closing_pending   [RANKS];
int unsigned     closing_unmatched [RANKS];
int unsigned     closing_rds       [RANKS];
int unsigned     closing_wrs       [RANKS];
longint unsigned closing_gap       [RANKS];
longint unsigned closing_gap_most  [RANKS];
longint unsigned closing_gap_cycle [RANKS];
longint unsigned closing_resume    [RANKS];

function automatic void closing_watch_start();
  for (int unsigned r = 0; r < RANKS; r++) begin
    closing_pending[r] = 0;
    closing_unmatched[r] = 0;
    closing_rds[r] = 0;
    closing_wrs[r] = 0;
    closing_gap[r] = 0;
    closing_gap_most[r] = 0;
    closing_gap_cycle[r] = 0;
    closing_resume[r] = 0;
  end
  random_watch = 1;
endfunction

always @(posedge clk)
  if (random_watch && rst_n === 1'b1) begin
    bit          rd_now [RANKS];
    int unsigned restart;
    restart = cycles_of(timing_active.rcd) + CLOSING_PIPELINE;
    for (int unsigned r = 0; r < RANKS; r++) rd_now[r] = 0;
    if (s_axi_arvalid === 1'b1 && s_axi_arready === 1'b1)
      closing_pending[line_to_loc(s_axi_araddr[34:6]).rank] += int'(s_axi_arlen) + 1;
    if (phy_cmd1_valid === 1'b1 && cmd_e'(phy_cmd1_cmd) == CMD_RD) begin
      rd_now[phy_cmd1_rank] = 1;
      closing_rds[phy_cmd1_rank]++;
      if (closing_pending[phy_cmd1_rank] != 0) closing_pending[phy_cmd1_rank]--;
      else closing_unmatched[phy_cmd1_rank]++;
    end
    if (phy_cmd1_valid === 1'b1 && cmd_e'(phy_cmd1_cmd) == CMD_WR) closing_wrs[phy_cmd1_rank]++;
    if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFAB)
      closing_resume[phy_cmd0_rank] = cycle + cycles_of(timing_active.rfc) + restart;
    if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFSB)
      closing_resume[phy_cmd0_rank] = cycle + cycles_of(timing_active.rfcsb) + restart;
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (rd_now[r]) begin
        closing_gap[r] = 0;
      end else if (closing_pending[r] != 0 && cycle >= closing_resume[r]) begin
        closing_gap[r]++;
        if (closing_gap[r] > closing_gap_most[r]) begin
          closing_gap_most[r] = closing_gap[r];
          closing_gap_cycle[r] = cycle;
        end
      end
    end
  end

// Longest gap we accept, in cycles. Between two refreshes due, Scheduling bounds no slot that a
// rank loses to the other rank, so a rank can lose every column slot on phase for one tREFI. From
// the due on, its open banks with hits queued hold closing commands, which the closing hold lets
// through after at most one column command of the other rank, and the postponement limit gives
// the rank t_close + t_ref to close and refresh. The slack covers the command pipeline.
function automatic int unsigned closing_gap_bound(timing_t t, int unsigned hits, bit same_bank);
  return cycles_of(t.refi) + cycles_of(limit_t_close(t, hits) + limit_t_ref(t, same_bank)) +
         CLOSING_GAP_SLACK;
endfunction

function automatic string closing_gap_text();
  return $sformatf("longest gaps without a RD %0d and %0d cycles (ending in cycles %0d and %0d), %0d and %0d RD, %0d and %0d RD with no read pending",
                   closing_gap_most[0], closing_gap_most[1], closing_gap_cycle[0], closing_gap_cycle[1],
                   closing_rds[0], closing_rds[1], closing_unmatched[0], closing_unmatched[1]);
endfunction

task automatic closing_check_gaps(string name, int unsigned bound);
  for (int unsigned r = 0; r < RANKS; r++) begin
    if (closing_gap_most[r] > bound)
      fail($sformatf("%s: rank %0d went %0d cycles without a RD with reads pending, up to cycle %0d, bound %0d",
                     name, r, closing_gap_most[r], closing_gap_cycle[r], bound));
    if (closing_unmatched[r] != 0)
      fail($sformatf("%s: bench fault, %0d RD of rank %0d with no read pending", name,
                     closing_unmatched[r], r));
  end
endtask

// Owed count as the controller keeps it after a reset with the DRAM initialized, from the pins.
// It starts at 16 in the first cycle with rst_n high, where the refresh timer restarts at the
// reset tREFI, and the bound holds once the 16 are paid. A COMMIT write followed by a read of
// COMMIT 0 gives the new tREFI to the intervals that start after the next due. A swap shortly
// before that read would have given it to one interval more, so this count is never above the
// controller's.
bit              closing_ctrl_arm = 0;
bit              closing_ctrl_low = 0;
bit              closing_ctrl_on = 0;
bit              closing_ctrl_commit = 0;
longint          closing_ctrl_refi;
longint          closing_ctrl_refi_next;
longint          closing_ctrl_refi_after;
longint          closing_ctrl_next_nck;
longint          closing_ctrl_ticks;
int unsigned     closing_ctrl_paid [RANKS][BANKS_PER_GROUP];
bit              closing_ctrl_recovered [RANKS];
longint          closing_ctrl_most [RANKS];
longint unsigned closing_ctrl_most_cycle [RANKS];
int unsigned     closing_ctrl_over = 0;
string           closing_ctrl_text = "";

function automatic longint closing_ctrl_owed(int unsigned rank, output bit recovered);
  int unsigned least = closing_ctrl_paid[rank][0];
  for (int unsigned s = 1; s < BANKS_PER_GROUP; s++)
    if (closing_ctrl_paid[rank][s] < least) least = closing_ctrl_paid[rank][s];
  recovered = least >= WARM_RESET_OWED;
  return longint'(WARM_RESET_OWED) + closing_ctrl_ticks - longint'(least);
endfunction

function automatic void closing_ctrl_start();
  closing_ctrl_arm = 0;
  closing_ctrl_low = 0;
  closing_ctrl_on = 1;
  closing_ctrl_commit = 0;
  closing_ctrl_refi = longint'(TIMING_DEFAULT.refi);
  closing_ctrl_refi_next = 0;
  closing_ctrl_next_nck = longint'(cycle) * NCK_PER_CYCLE + closing_ctrl_refi;
  closing_ctrl_ticks = 0;
  closing_ctrl_over = 0;
  closing_ctrl_text = "";
  for (int unsigned r = 0; r < RANKS; r++) begin
    for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) closing_ctrl_paid[r][s] = 0;
    closing_ctrl_recovered[r] = 0;
    closing_ctrl_most[r] = 0;
    closing_ctrl_most_cycle[r] = 0;
  end
endfunction

function automatic void closing_ctrl_sample();
  if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFAB)
    for (int unsigned s = 0; s < BANKS_PER_GROUP; s++) closing_ctrl_paid[phy_cmd0_rank][s]++;
  if (phy_cmd0_valid === 1'b1 && cmd_e'(phy_cmd0_cmd) == CMD_REFSB)
    closing_ctrl_paid[phy_cmd0_rank][phy_cmd0_bank[BA_W-1:0]]++;
  if (psel && penable && pready && !pslverr && paddr == REG_COMMIT) begin
    if (pwrite && pwdata[0]) closing_ctrl_commit = 1;
    if (!pwrite && !prdata[0] && closing_ctrl_commit) begin
      closing_ctrl_commit = 0;
      closing_ctrl_refi_next = closing_ctrl_refi_after;
    end
  end
  while (closing_ctrl_next_nck <= longint'(cycle) * NCK_PER_CYCLE) begin
    closing_ctrl_ticks++;
    if (closing_ctrl_refi_next != 0) begin
      closing_ctrl_refi = closing_ctrl_refi_next;
      closing_ctrl_refi_next = 0;
    end
    closing_ctrl_next_nck += closing_ctrl_refi;
  end
  for (int unsigned r = 0; r < RANKS; r++) begin
    bit     recovered;
    longint owed;
    owed = closing_ctrl_owed(r, recovered);
    if (recovered) closing_ctrl_recovered[r] = 1;
    if (!closing_ctrl_recovered[r]) continue;
    if (owed > closing_ctrl_most[r]) begin
      closing_ctrl_most[r] = owed;
      closing_ctrl_most_cycle[r] = cycle + 1;
    end
    if (owed > longint'(ref_postpone) + 1) begin
      if (closing_ctrl_over == 0)
        closing_ctrl_text = $sformatf("rank %0d owes %0d from cycle %0d, POSTPONE + 1 is %0d", r,
                                      owed, cycle + 1, ref_postpone + 1);
      closing_ctrl_over++;
    end
  end
endfunction

always @(posedge clk) begin
  if (closing_ctrl_arm && rst_n !== 1'b1) closing_ctrl_low = 1;
  else if (closing_ctrl_arm && closing_ctrl_low) closing_ctrl_start();
  if (closing_ctrl_on && rst_n === 1'b1) closing_ctrl_sample();
end

// The bound monitor of the postponement tests, with its tick count taken up from the model's
// present count, which lies below zero after a reset with the DRAM initialized
function automatic void closing_bound_start();
  bound_reset_counts();
  bound_status_reads = 0;
  bound_last_ticks = u_dram.owed_refreshes(0);
  bound_monitor = 1;
endfunction

// Refresh settings and a timing set near the postponement limit, from the reset values. Each
// write is checked against values in force that the limits accept: MAINT_HIT and the mode at the
// default set, a higher POSTPONE before the commit and a lower one after it. A rank takes the
// mode a few cycles after the CTRL write, and the commit waits for that, because until then
// t_ref is the larger of the two modes.
task automatic closing_set_postpone(int unsigned postpone, string name);
  reg_write_taken(REG_REF_CFG, postpone, $sformatf("%s: REF_CFG.POSTPONE %0d", name, postpone));
  ref_postpone = postpone;
  u_dram.set_refresh(ref_enable, ref_same_bank, postpone);
endtask

task automatic closing_program(timing_t timing, int unsigned postpone, int unsigned hits,
                               bit same_bank, string name);
  logic [31:0] ctrl;
  if (!limits_ok(timing, postpone, hits, same_bank))
    fail($sformatf("%s: bench fault, the set lies outside the limits: %s", name,
                   limit_text(timing, postpone, hits, same_bank)));
  set_maint_hit(hits);
  if (same_bank) begin
    reg_read(REG_CTRL, ctrl);
    ctrl[CTRL_REF_SAME_BANK] = 1'b1;
    reg_write_taken(REG_CTRL, ctrl, $sformatf("%s: CTRL.REF_SAME_BANK 1", name));
    ref_same_bank = 1;
    u_dram.set_refresh(ref_enable, 1, ref_postpone);
    wait_cycles(CLOSING_TAKE_CYCLES);
  end
  if (postpone > ref_postpone) closing_set_postpone(postpone, name);
  commit_timing(timing);
  if (postpone < ref_postpone) closing_set_postpone(postpone, name);
  $display("%s: %s", name, limit_text(timing, postpone, hits, same_bank));
endtask

// A second power-up within the test: the bench's view of the registers returns to the reset
// values, the DRAM model starts as new and the PHY initializes the DRAM again
task automatic closing_power_up();
  timing_active = TIMING_DEFAULT;
  ref_postpone = REF_CFG_POSTPONE_RESET;
  ref_same_bank = 0;
  ref_enable = 1;
  maint_hit = 4;
  fork
    cold_start();
    begin
      wait (rst_n === 1'b0);
      @(posedge clk);
      u_dram.power_on();
    end
  join
endtask

// Traffic
bit    closing_stream_rank = 0;
line_t closing_hot [RANKS][$];

function automatic void closing_make_hot();
  for (int unsigned r = 0; r < RANKS; r++) begin
    closing_hot[r].delete();
    for (int unsigned n = 0; n < CLOSING_HOT_ROWS; n++) begin
      int unsigned bank = rand_below(BANKS_PER_RANK);
      int unsigned row = rand_below(65536);
      for (int unsigned l = 0; l < CLOSING_HOT_PER_ROW; l++)
        closing_hot[r].push_back(make_line(r, bank, row, rand_below(128)));
    end
  end
endfunction

function automatic line_t closing_random_line(int unsigned rank);
  return make_line(rank, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128));
endfunction

// One burst in a new row. Lane 0 takes the even bank groups in turn and lane 1 the odd ones,
// so the two lanes of a rank never share a bank group.
function automatic int unsigned closing_lane_bank(int unsigned lane, int unsigned index);
  return ((2 * index + lane) % BANK_GROUPS) * BANKS_PER_GROUP + rand_below(BANKS_PER_GROUP);
endfunction

task automatic closing_read_burst(int unsigned rank, int unsigned lane, int unsigned index);
  line_t line = make_line(rank, closing_lane_bank(lane, index), rand_below(65536),
                          rand_below(2) * CLOSING_STREAM_LINES);
  u_axi.read(req_id(closing_stream_req(rank, lane), index), line_addr(line),
             8'(CLOSING_STREAM_LINES - 1));
endtask

task automatic closing_write_burst(int unsigned rank, int unsigned lane, int unsigned index);
  int unsigned bank = closing_lane_bank(lane, index);
  line_t       line = make_line(rank, bank, rand_below(65536),
                                rand_below(128 / CLOSING_WRITE_LINES) * CLOSING_WRITE_LINES);
  data_t       data_list[$];
  strb_t       strb_list[$];
  for (int unsigned n = 0; n < CLOSING_WRITE_LINES; n++) begin
    data_list.push_back(random_data());
    strb_list.push_back(STRB_FULL);
  end
  u_axi.write(req_id(closing_stream_req(rank, lane), index), line_addr(line),
              8'(CLOSING_WRITE_LINES - 1), BURST_INCR, data_list, strb_list);
endtask

// Read bursts to one rank, CLOSING_LANE_BURSTS of them in flight on each lane
task automatic closing_read_stream(int unsigned rank);
  int unsigned index[CLOSING_LANES];
  foreach (index[lane]) index[lane] = 0;
  while (!bound_stop) begin
    for (int unsigned lane = 0; lane < CLOSING_LANES; lane++)
      if (model.outstanding_reads_of(closing_stream_req(rank, lane)) < CLOSING_LANE_BURSTS &&
          u_axi.ar_backlog() == 0) begin
        closing_read_burst(rank, lane, index[lane]);
        index[lane]++;
      end
    @(posedge clk);
  end
endtask

// The saturating stream of the random test, on whichever rank has the role. Write bursts take
// the lanes in turn.
task automatic closing_role_stream(bit writes);
  int unsigned index[CLOSING_LANES];
  int unsigned turn = 0;
  foreach (index[lane]) index[lane] = 0;
  while (!bound_stop) begin
    int unsigned rank = closing_stream_rank;
    if (writes) begin
      if (model.outstanding_writes() < CLOSING_WRITE_BURSTS && u_axi.aw_backlog() == 0) begin
        closing_write_burst(rank, turn, index[turn]);
        index[turn]++;
        turn = (turn + 1) % CLOSING_LANES;
      end
    end else begin
      for (int unsigned lane = 0; lane < CLOSING_LANES; lane++)
        if (model.outstanding_reads_of(closing_stream_req(rank, lane)) < CLOSING_LANE_BURSTS &&
            u_axi.ar_backlog() == 0) begin
          closing_read_burst(rank, lane, index[lane]);
          index[lane]++;
        end
    end
    @(posedge clk);
  end
endtask

// Single-line reads, full writes and partial writes on the other rank, half of them to hot lines
task automatic closing_role_sparse();
  int unsigned index = 0;
  while (!bound_stop) begin
    int unsigned rank = RANKS - 1 - closing_stream_rank;
    logic  [7:0] id = req_id(closing_sparse_req(rank), index);
    line_t       line = rand_pct(50) ? closing_hot[rank][rand_below(closing_hot[rank].size())] :
                                       closing_random_line(rank);
    index++;
    wait_cycles(8 + rand_below(32));
    if (bound_stop) break;
    throttle(4);
    case (rand_below(4))
      0, 1: read_line(id, line);
      2: write_line(id, line, random_data());
      default: write_line(id, line, random_data(), random_strb());
    endcase
  end
endtask

task automatic closing_sparse_reads(int unsigned rank);
  int unsigned index = 0;
  while (!bound_stop) begin
    wait_cycles(8 + rand_below(32));
    if (bound_stop) break;
    throttle(4);
    read_line(req_id(closing_sparse_req(rank), index), closing_random_line(rank));
    index++;
  end
endtask

task automatic closing_wait_ticks(int unsigned ticks);
  int unsigned first = bound_ticks;
  while (bound_ticks < first + ticks) bound_wait_tick();
endtask

function automatic string closing_set_text(timing_t t);
  return $sformatf("tRANK %0d, tRTW %0d, tCCD_S %0d, tCCD_L %0d, tRFC %0d, tRFCsb %0d, tRFM %0d, tDRFM %0d, tREFI %0d nCK",
                   t.rank_turn, t.rtw, t.ccd_s, t.ccd_l, t.rfc, t.rfcsb, t.rfm, t.drfm, t.refi);
endfunction

function automatic string closing_latency(int unsigned req);
  if (model.lat_count[req] == 0) return "none";
  return $sformatf("%0d", model.lat_max[req]);
endfunction

function automatic string closing_stream_latency(int unsigned rank);
  longint unsigned most = 0;
  int unsigned     count = 0;
  for (int unsigned lane = 0; lane < CLOSING_LANES; lane++) begin
    count += model.lat_count[closing_stream_req(rank, lane)];
    if (model.lat_max[closing_stream_req(rank, lane)] > most)
      most = model.lat_max[closing_stream_req(rank, lane)];
  end
  if (count == 0) return "none";
  return $sformatf("%0d", most);
endfunction

// Random set around the postponement limit. POSTPONE is drawn from the values at which the
// postponement limit, not the commit limit, sets the least tREFI, and tREFI lies 1 to 4 nCK
// above need / max(POSTPONE, 1). Seeds 2 and 3 run RFMs at a low RAAIMT and RAAMMT, and seeds 2
// and 4 stream writes instead of reads. The stream and the sparse traffic swap ranks after half
// the ticks. The refusals come last, so a register block that takes them still runs the traffic.
task automatic test_refresh_closing_random();
  string           name = "refresh_closing_random";
  timing_t         timing = limit_short_timing(0);
  timing_t         step;
  bit              same_bank = rand_below(2);
  bit              rfm = seed[1];
  bit              write_stream = !seed[0];
  int unsigned     hits = rand_below(3);
  int unsigned     raaimt = 1 + rand_below(2);
  int unsigned     raammt = raaimt + 1 + rand_below(4);
  int unsigned     need;
  int unsigned     commit_nck;
  int unsigned     most_intervals = 1;
  int unsigned     postpone;
  int unsigned     least_refi;
  int unsigned     first_stream;
  int unsigned     drains;
  int unsigned     rfm_base;
  int unsigned     drfm_base;
  int unsigned     refab_base;
  int unsigned     refsb_base;
  longint unsigned begin_cycle;
  longint unsigned swap_cycle = 0;
  logic     [31:0] ctrl;
  logic     [31:0] hit_limit;
  string           rfm_text = "RFM off";
  string           stream_text = "read";

  // The set
  timing.rank_turn = 8'(rand_below(13));
  timing.rtw = 8'(8 + rand_below(9));
  timing.ccd_s = 8'(4 + rand_below(5));
  timing.ccd_l = 8'(8 + rand_below(9));
  timing.rfc = 12'(24 + rand_below(73));
  timing.rfcsb = 12'(16 + rand_below(33));
  timing.rfm = 12'(24 + rand_below(73));
  timing.drfm = 12'(24 + rand_below(73));
  need = limit_t_close(timing, hits) + limit_t_ref(timing, same_bank);
  commit_nck = 4 * commit_limit_of(timing);
  while (most_intervals < 15 && need / (most_intervals + 1) + 1 > commit_nck) most_intervals++;
  postpone = rand_below(most_intervals + 1);
  least_refi = need / ((postpone > 1) ? postpone : 1) + 1;
  timing.refi = 16'(least_refi + rand_below(4));
  step = timing;
  step.refi = 16'(least_refi - 1);
  $display("%s: %s, MAINT_HIT %0d, POSTPONE %0d, %s mode, t_close + t_ref %0d nCK, 4 x T_commit %0d nCK, least tREFI %0d nCK",
           name, closing_set_text(timing), hits, postpone, closing_mode_text(same_bank), need,
           commit_nck, least_refi);
  if (least_refi <= commit_nck || !limits_ok(timing, postpone, hits, same_bank) ||
      limits_ok(step, postpone, hits, same_bank))
    fail($sformatf("%s: bench fault, the drawn set is not just inside the postponement limit", name));

  // Power-up, the set, then RFM or no RFM
  start();
  closing_program(timing, postpone, hits, same_bank, name);
  reg_read(REG_CTRL, ctrl);
  if (write_stream) stream_text = "write";
  if (rfm) begin
    rfm_text = $sformatf("RFM at RAAIMT %0d and RAAMMT %0d", raaimt, raammt);
    reg_write(REG_RAA_CFG, (raammt << 16) | raaimt);
    reg_expect(REG_RAA_CFG, (raammt << 16) | raaimt, 32'h03FF_00FF, {name, ": RAA_CFG"});
  end else begin
    ctrl[CTRL_RFM_ENABLE] = 1'b0;
    reg_write_taken(REG_CTRL, ctrl, {name, ": CTRL.RFM_ENABLE 0"});
  end
  reg_write(REG_CNT_CLEAR, 32'h0);
  rfm_base = u_dram.cnt_rfm;
  drfm_base = u_dram.cnt_drfm;
  refab_base = u_dram.cnt_refab;
  refsb_base = u_dram.cnt_refsb;
  watchdog_limit = cycle + 2 * (CLOSING_RANDOM_TICKS + 4) * cycles_of(timing.refi) +
                   cycles_of(TIMING_DEFAULT.refi) + 150_000;

  // Traffic, with the roles swapped after half the ticks
  closing_make_hot();
  closing_stream_rank = rand_below(RANKS);
  first_stream = closing_stream_rank;
  closing_bound_start();
  closing_watch_start();
  bound_stop = 0;
  begin_cycle = cycle;
  fork
    closing_role_stream(write_stream);
    closing_role_sparse();
    bound_poll_status();
    begin
      closing_wait_ticks(CLOSING_RANDOM_TICKS);
      closing_stream_rank = !closing_stream_rank;
      swap_cycle = cycle;
      closing_wait_ticks(CLOSING_RANDOM_TICKS);
      bound_stop = 1;
    end
  join
  wait_quiet(100_000);
  bound_monitor = 0;
  random_watch = 0;
  reg_field(REG_CNT_DRAIN, 0, 16, drains);

  $display(
      "RESULT %s: %s, POSTPONE %0d, MAINT_HIT %0d, %s mode, %s, %s stream on rank %0d then %0d (swap in cycle %0d); t_close + t_ref %0d nCK against %0d x tREFI; %0d ticks in %0d cycles; most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads; longest single-line read %s and %s cycles, longest 64-line read %s and %s cycles; %0d and %0d RD, %0d and %0d WR; %0d REFab, %0d REFsb, %0d RFM, %0d DRFM, %0d drains",
      name, closing_set_text(timing), postpone, hits, closing_mode_text(same_bank), rfm_text,
      stream_text, first_stream, 1 - first_stream, swap_cycle, need,
      (postpone > 1) ? postpone : 1, bound_ticks, cycle - begin_cycle, bound_most[0],
      bound_most[1], bound_status_most[0], bound_status_most[1], bound_status_reads,
      closing_latency(closing_sparse_req(0)), closing_latency(closing_sparse_req(1)),
      closing_stream_latency(0), closing_stream_latency(1),
      closing_rds[0], closing_rds[1], closing_wrs[0], closing_wrs[1],
      u_dram.cnt_refab - refab_base, u_dram.cnt_refsb - refsb_base, u_dram.cnt_rfm - rfm_base,
      u_dram.cnt_drfm - drfm_base, drains);

  bound_check_most(name);
  for (int unsigned r = 0; r < RANKS; r++)
    if (closing_rds[r] + closing_wrs[r] < 16 * CLOSING_RANDOM_TICKS)
      fail($sformatf("%s: only %0d column commands to rank %0d, so the traffic missed its purpose", name,
                     closing_rds[r] + closing_wrs[r], r));
  if (rfm && u_dram.cnt_rfm == rfm_base)
    fail($sformatf("%s: no RFM at RAAIMT %0d, so the stimulus missed its purpose", name, raaimt));
  if (write_stream && drains == 0) fail($sformatf("%s: no write drain, so the stimulus missed its purpose", name));
  wait_host_idle();
  check_backdoor();

  // One step past the limit from the set in force
  limit_commit_refused(step, $sformatf("%s: COMMIT at tREFI %0d nCK", name, step.refi));
  if (!limit_postpone_ok(timing, postpone, hits + 1, same_bank)) begin
    reg_read(REG_HIT_LIMIT, hit_limit);
    hit_limit[HIT_LIMIT_MAINT_HIT+:8] = 8'(hits + 1);
    limit_expect_refused(REG_HIT_LIMIT, hit_limit, 4'hF, $sformatf("%s: MAINT_HIT %0d", name, hits + 1));
  end else begin
    $display("%s: MAINT_HIT %0d not tried, the postponement limit accepts it", name, hits + 1);
  end
  if (postpone < 2)
    $display("%s: no lower POSTPONE tried, because max(POSTPONE, 1) cannot fall below 1", name);
  else if (limit_postpone_ok(timing, postpone - 1, hits, same_bank))
    $display("%s: POSTPONE %0d not tried, the postponement limit accepts it", name, postpone - 1);
  else
    limit_expect_refused(REG_REF_CFG, postpone - 1, 4'hF, $sformatf("%s: POSTPONE %0d", name, postpone - 1));
endtask

// Both ranks stream reads at tRANK 6, once in all-bank mode and once, after a second power-up,
// in same-bank mode, each at the least tREFI that the limits accept. Seed 1 runs at the reset
// POSTPONE, where the commit limit sets tREFI, and seed 2 at POSTPONE 1.
task automatic test_refresh_closing_both();
  string       name = "refresh_closing_both";
  int unsigned postpone = seed[0] ? REF_CFG_POSTPONE_RESET : 1;

  for (int unsigned mode = 0; mode < 2; mode++) begin
    timing_t         timing = limit_short_timing(0);
    int unsigned     bound;
    longint unsigned begin_cycle;

    timing.rank_turn = 8'd6;
    timing.refi = 16'(limit_least_refi(timing, postpone, 0, mode[0]));
    bound = closing_gap_bound(timing, 0, mode[0]);
    if (mode == 0) start();
    else closing_power_up();
    closing_program(timing, postpone, 0, mode[0], name);
    watchdog_limit = cycle + (CLOSING_BOTH_TICKS + 4) * cycles_of(timing.refi) +
                     cycles_of(TIMING_DEFAULT.refi) + 100_000;

    closing_bound_start();
    closing_watch_start();
    bound_stop = 0;
    begin_cycle = cycle;
    fork
      closing_read_stream(0);
      closing_read_stream(1);
      bound_poll_status();
      begin
        closing_wait_ticks(CLOSING_BOTH_TICKS);
        bound_stop = 1;
      end
    join
    random_watch = 0;
    wait_quiet(100_000);
    bound_monitor = 0;

    $display(
        "RESULT %s: %s mode, POSTPONE %0d, MAINT_HIT 0, %s; %0d ticks in %0d cycles; most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads; %s, bound %0d cycles; %0d and %0d REFab, %0d and %0d ACT",
        name, closing_mode_text(mode[0]), postpone, closing_set_text(timing), bound_ticks,
        cycle - begin_cycle, bound_most[0], bound_most[1], bound_status_most[0], bound_status_most[1],
        bound_status_reads, closing_gap_text(), bound, bound_refab[0], bound_refab[1],
        bound_acts[0], bound_acts[1]);

    bound_check_most(name);
    closing_check_gaps(name, bound);
    for (int unsigned r = 0; r < RANKS; r++)
      if (closing_rds[r] < 4 * CLOSING_BOTH_TICKS)
        fail($sformatf("%s: only %0d RD to rank %0d, so the traffic missed its purpose", name,
                       closing_rds[r], r));
    wait_host_idle();
    check_backdoor();
  end
endtask

task automatic closing_guard_polls();
  while (!bound_stop) begin
    wait_cycles(GUARD_POLL_CYCLES);
    if (!bound_stop) guard_poll();
  end
endtask

// Streams and single reads on both ranks for a number of ticks
task automatic closing_guard_stretch(int unsigned ticks);
  bound_stop = 0;
  fork
    closing_read_stream(0);
    closing_read_stream(1);
    closing_sparse_reads(0);
    closing_sparse_reads(1);
    bound_poll_status();
    closing_guard_polls();
    begin
      closing_wait_ticks(ticks);
      bound_stop = 1;
    end
  join
  random_watch = 0;
  wait_quiet(100_000);
endtask

// Every ACT of a guarded rank posts a DRFM of its row, so its open banks hold closing commands
// nearly all the time. First one rank is guarded: it alone takes ACTs after power-up, and a
// WINDOW_LOG2 change then starts its guard and not the other's. Then a controller reset with the
// DRAM kept guards both. MAINT_HIT 0 and the short tREFI are those of the hammer-guard tests,
// and the guard monitor of those tests checks that every ACT of a guarded rank is followed by
// the DRFM of its row. After the reset the model's owed count lies far below the controller's,
// because the recovery refreshes pay ahead, so the bound is judged on the controller's count
// kept from the pins.
task automatic test_refresh_closing_guard_progress();
  string           name = "refresh_closing_guard_progress";
  int unsigned     guarded = rand_below(RANKS);
  int unsigned     other = RANKS - 1 - guarded;
  timing_t         timing = guard_timing(guard_least_refi());
  int unsigned     bound = closing_gap_bound(timing, GUARD_MAINT_HIT, 0);
  int unsigned     acts_before;
  int unsigned     drfm_base;
  longint unsigned begin_cycle;

  foreach (guard_owes[r, b]) guard_owes[r][b] = 0;
  foreach (guard_started[r]) begin
    guard_started[r] = 0;
    guard_on[r] = 0;
    guard_arm_pending[r] = 0;
  end
  guard_errors = 0;
  guard_acts = 0;
  guard_drfms = 0;
  watchdog_limit = 2 * (CLOSING_GUARD_TICKS + 8) * cycles_of(timing.refi) + 300_000;

  start();
  set_maint_hit(GUARD_MAINT_HIT);
  commit_timing(timing);
  guard_monitor = 1;
  $display("%s: rank %0d guarded first, %s, MAINT_HIT %0d, POSTPONE %0d, gap bound %0d cycles",
           name, guarded, closing_set_text(timing), maint_hit, ref_postpone, bound);

  // ACTs on the guarded rank alone, then the window change
  for (int unsigned i = 0; i < CLOSING_WARMUP_READS; i++) begin
    throttle(4);
    read_line(req_id(closing_sparse_req(guarded), i), closing_random_line(guarded));
  end
  wait_quiet();
  if (guard_rank_acted[other])
    fail($sformatf("%s: bench fault, rank %0d took an ACT before the window change", name, other));
  guard_hammer_registers(CLOSING_WINDOW_LOG2, CLOSING_POST_LEVEL);
  wait_cycles(4);
  guard_poll(" after the window change");
  if (!guard_on[guarded] || guard_started[other])
    fail($sformatf("%s: bench fault, the window change did not start the guard of rank %0d alone",
                   name, guarded));

  // One rank guarded
  acts_before = guard_acts;
  drfm_base = u_dram.cnt_drfm;
  closing_bound_start();
  closing_watch_start();
  begin_cycle = cycle;
  closing_guard_stretch(CLOSING_GUARD_TICKS);
  bound_monitor = 0;
  $display(
      "RESULT %s: rank %0d guarded, rank %0d not; %0d ticks in %0d cycles; %0d and %0d RD; most owed %0d and %0d (model), STATUS.OWED at most %0d and %0d in %0d reads; %s, bound %0d cycles; %0d ACT under the guard, %0d DRFM",
      name, guarded, other, bound_ticks, cycle - begin_cycle, closing_rds[0], closing_rds[1],
      bound_most[0], bound_most[1], bound_status_most[0], bound_status_most[1], bound_status_reads,
      closing_gap_text(), bound, guard_acts - acts_before, u_dram.cnt_drfm - drfm_base);
  bound_check_most(name);
  closing_check_gaps(name, bound);
  if (guard_acts == acts_before)
    fail($sformatf("%s: no ACT under the guard, so the stimulus missed its purpose", name));
  if (guard_started[other])
    fail($sformatf("%s: bench fault, rank %0d was guarded in the one-rank stretch", name, other));
  for (int unsigned r = 0; r < RANKS; r++)
    if (closing_rds[r] < CLOSING_GUARD_TICKS)
      fail($sformatf("%s: only %0d RD to rank %0d with one rank guarded, so the traffic missed its purpose",
                     name, closing_rds[r], r));

  // Both ranks guarded after a reset with the DRAM kept
  closing_ctrl_refi_after = longint'(timing.refi);
  closing_ctrl_arm = 1;
  guard_reset(CLOSING_WINDOW_LOG2, CLOSING_POST_LEVEL);
  wait_rfm_quiet();
  if (!closing_ctrl_on)
    fail($sformatf("%s: bench fault, the controller's owed count did not start at the reset", name));
  acts_before = guard_acts;
  drfm_base = u_dram.cnt_drfm;
  closing_bound_start();
  closing_watch_start();
  begin_cycle = cycle;
  closing_guard_stretch(CLOSING_GUARD_TICKS);
  bound_monitor = 0;
  closing_ctrl_on = 0;
  $display(
      "RESULT %s: both ranks guarded after a reset; %0d ticks in %0d cycles; %0d and %0d RD; most owed %0d and %0d from cycles %0d and %0d (the controller's count from the pins), STATUS.OWED at most %0d and %0d in %0d reads; %s, bound %0d cycles; %0d ACT under the guard, %0d DRFM; %0d guard errors in the test",
      name, bound_ticks, cycle - begin_cycle, closing_rds[0], closing_rds[1], closing_ctrl_most[0],
      closing_ctrl_most[1], closing_ctrl_most_cycle[0], closing_ctrl_most_cycle[1],
      bound_status_most[0], bound_status_most[1], bound_status_reads, closing_gap_text(), bound,
      guard_acts - acts_before, u_dram.cnt_drfm - drfm_base, guard_errors);
  bound_check_most(name);
  if (closing_ctrl_over != 0)
    fail($sformatf("%s: %0d cycles above the bound after the reset, the first: %s", name,
                   closing_ctrl_over, closing_ctrl_text));
  if (!closing_ctrl_recovered[0] || !closing_ctrl_recovered[1])
    fail($sformatf("%s: bench fault, the controller's count never saw the 16 recovery refreshes paid", name));
  closing_check_gaps(name, bound);
  if (guard_acts == acts_before)
    fail($sformatf("%s: no ACT under the guard after the reset, so the stimulus missed its purpose", name));
  for (int unsigned r = 0; r < RANKS; r++) begin
    if (!guard_on[r]) fail($sformatf("%s: bench fault, rank %0d not guarded after the reset", name, r));
    if (closing_rds[r] < CLOSING_GUARD_TICKS)
      fail($sformatf("%s: only %0d RD to rank %0d after the reset, so the traffic missed its purpose",
                     name, closing_rds[r], r));
  end
  if (guard_errors != 0)
    fail($sformatf("%s: %0d hammer guard errors, the first: %s", name, guard_errors, guard_first_error));
  guard_monitor = 0;
endtask
