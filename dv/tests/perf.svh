// Throughput and latency targets

// ACT slots per rank. A cycle counts as lost when tFAW, tRRD_S, tRRD_L and the state of some
// closed bank (tRP, tRC, refresh busy) allow an ACT at one of its phases, a read to that bank has
// waited since its ACT could first issue (4 cycles after it reaches the scheduler), and no ACT
// went to the rank. Lost cycles are split by what else held the row slot. The monitor cannot see
// a pending refresh, RFM or DRFM, so lost cycles are also split by whether the gap they fall in
// ended with an ACT or with a REFab or REFsb of the rank.
localparam int unsigned GROUPS_PER_RANK = BANKS_PER_RANK / BANKS_PER_GROUP;
localparam longint LONG_AGO = -1_000_000;

typedef struct {
  logic [ROW_W-1:0] row;
  logic [COL_W-1:0] col;
  longint unsigned  ready;
} waiting_read_t;

typedef struct {
  longint unsigned cycles;
  longint unsigned acts;
  longint unsigned rank_open;
  longint unsigned rank_idle;
  longint unsigned lost_row_slot;
  longint unsigned lost_command_bus;
  longint unsigned lost_free_before_act;
  longint unsigned lost_free_before_refresh;
  longint unsigned gap_free;
  longint unsigned slip_nck;
  longint unsigned ready_reads;
  longint unsigned no_ready_read;
} act_slots_t;

bit               act_watch = 0;
act_slots_t       act_slots [RANKS];
waiting_read_t    act_waiting [RANKS][BANKS_PER_RANK][$];
bit               act_open [RANKS][BANKS_PER_RANK];
logic [ROW_W-1:0] act_row [RANKS][BANKS_PER_RANK];
longint           act_at [RANKS][BANKS_PER_RANK];
longint           pre_at [RANKS][BANKS_PER_RANK];
longint           column_pre_bound [RANKS][BANKS_PER_RANK];
longint           maint_until [RANKS][BANKS_PER_RANK];
longint           rank_acts [RANKS][4];
longint           group_act_at [RANKS][GROUPS_PER_RANK];
longint           rank_rd_at [RANKS];
longint           group_rd_at [RANKS][GROUPS_PER_RANK];
longint           burst_end_at [RANKS];
longint           last_command_at = LONG_AGO;
longint unsigned  refab_cycles [RANKS][$];

initial begin
  foreach (act_at[r, b]) begin
    act_open[r][b] = 0;
    act_at[r][b] = LONG_AGO;
    pre_at[r][b] = LONG_AGO;
    column_pre_bound[r][b] = LONG_AGO;
    maint_until[r][b] = LONG_AGO;
  end
  foreach (rank_acts[r, i]) rank_acts[r][i] = LONG_AGO;
  foreach (group_act_at[r, g]) begin
    group_act_at[r][g] = LONG_AGO;
    group_rd_at[r][g] = LONG_AGO;
  end
  foreach (rank_rd_at[r]) begin
    rank_rd_at[r] = LONG_AGO;
    burst_end_at[r] = LONG_AGO;
  end
end

function automatic longint latest(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// Phases of this cycle at which the rank rules allow an ACT, one bit per phase
function automatic logic [3:0] rank_act_phases(int unsigned rank);
  logic [3:0] phases = '0;
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = t >= rank_acts[rank][0] + longint'(timing_active.rrd_s) &&
        t >= rank_acts[rank][3] + longint'(timing_active.faw);
  end
  return phases;
endfunction

function automatic logic [3:0] bank_act_phases(int unsigned rank, int unsigned bank);
  logic [3:0] phases = '0;
  if (act_open[rank][bank]) return phases;
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = t >= pre_at[rank][bank] + longint'(timing_active.rp) &&
        t >= act_at[rank][bank] + longint'(timing_active.rc) && t >= maint_until[rank][bank] &&
        t >= group_act_at[rank][bank/BANKS_PER_GROUP] + longint'(timing_active.rrd_l);
  end
  return phases;
endfunction

// Phases at which a RD to the open row of a bank meets tRCD, tCCD and the data bus
function automatic logic [3:0] bank_rd_phases(int unsigned rank, int unsigned bank);
  logic [3:0] phases = '0;
  longint cl = longint'(timing_active.cl);
  if (!act_open[rank][bank]) return phases;
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = t >= act_at[rank][bank] + longint'(timing_active.rcd) &&
        t >= rank_rd_at[rank] + longint'(timing_active.ccd_s) &&
        t >= group_rd_at[rank][bank/BANKS_PER_GROUP] + longint'(timing_active.ccd_l) &&
        t + cl >= burst_end_at[rank];
    for (int unsigned other = 0; other < RANKS; other++)
      if (other != rank && t + cl < burst_end_at[other] + longint'(timing_active.rank_turn))
        phases[p] = 0;
  end
  return phases;
endfunction

function automatic logic [3:0] bank_pre_phases(int unsigned rank, int unsigned bank);
  logic [3:0] phases = '0;
  if (!act_open[rank][bank]) return phases;
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = t >= act_at[rank][bank] + longint'(timing_active.ras) &&
        t >= column_pre_bound[rank][bank];
  end
  return phases;
endfunction

function automatic bit read_ready(int unsigned rank, int unsigned bank);
  foreach (act_waiting[rank][bank][i]) if (act_waiting[rank][bank][i].ready <= cycle) return 1;
  return 0;
endfunction

// Phases of one slot left free by the command bus, given the commands issued in the last cycle
// and in the other slot of this one
function automatic logic [3:0] bus_free_phases(bit column = 0);
  logic [3:0] phases = '0;
  bit         other_valid = column ? phy_cmd0_valid : phy_cmd1_valid;
  longint     other_at = longint'(NCK_PER_CYCLE * cycle) +
      longint'(column ? phy_cmd0_phase : phy_cmd1_phase);
  for (int p = 0; p < NCK_PER_CYCLE; p++) begin
    longint t = longint'(NCK_PER_CYCLE * cycle) + p;
    phases[p] = t >= last_command_at + 2;
    if (other_valid && t < other_at + 2 && other_at < t + 2) phases[p] = 0;
  end
  return phases;
endfunction

task automatic act_account();
  for (int unsigned r = 0; r < RANKS; r++) begin
    logic [3:0] rank_phases = rank_act_phases(r);
    logic [3:0] ready_phases = '0;
    int unsigned ready_count = 0;
    bit acted = phy_cmd0_valid && phy_cmd0_cmd == CMD_ACT && phy_cmd0_rank == r;
    for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
      if (act_open[r][b] || !read_ready(r, b)) continue;
      ready_count++;
      ready_phases |= bank_act_phases(r, b) & rank_phases;
    end
    act_slots[r].cycles++;
    act_slots[r].ready_reads += ready_count;
    if (acted) begin
      act_slots[r].acts++;
      if (ready_phases != 0)
        for (int p = 0; p < NCK_PER_CYCLE; p++)
          if (ready_phases[p]) begin
            if (phy_cmd0_phase > p) act_slots[r].slip_nck += phy_cmd0_phase - p;
            break;
          end
      act_slots[r].lost_free_before_act += act_slots[r].gap_free;
      act_slots[r].gap_free = 0;
    end
    if (rank_phases != 0) begin
      act_slots[r].rank_open++;
      if (!acted) begin
        act_slots[r].rank_idle++;
        if (ready_phases == 0) act_slots[r].no_ready_read++;
        else if (phy_cmd0_valid) act_slots[r].lost_row_slot++;
        else if ((ready_phases & bus_free_phases()) == 0) act_slots[r].lost_command_bus++;
        else act_slots[r].gap_free++;
      end
    end
    if (phy_cmd0_valid && phy_cmd0_rank == r &&
        (phy_cmd0_cmd == CMD_REFAB || phy_cmd0_cmd == CMD_REFSB)) begin
      act_slots[r].lost_free_before_refresh += act_slots[r].gap_free;
      act_slots[r].gap_free = 0;
    end
  end
endtask

task automatic act_update();
  longint row_at = longint'(NCK_PER_CYCLE * cycle) + longint'(phy_cmd0_phase);
  longint column_at = longint'(NCK_PER_CYCLE * cycle) + longint'(phy_cmd1_phase);
  int unsigned rank;
  int unsigned bank;

  if (phy_cmd0_valid) begin
    rank = phy_cmd0_rank;
    bank = phy_cmd0_bank;
    case (phy_cmd0_cmd)
      CMD_ACT: begin
        act_open[rank][bank] = 1;
        act_row[rank][bank] = phy_cmd0_row;
        act_at[rank][bank] = row_at;
        column_pre_bound[rank][bank] = LONG_AGO;
        for (int i = 3; i > 0; i--) rank_acts[rank][i] = rank_acts[rank][i-1];
        rank_acts[rank][0] = row_at;
        group_act_at[rank][bank/BANKS_PER_GROUP] = row_at;
      end
      CMD_PRE: begin
        act_open[rank][bank] = 0;
        pre_at[rank][bank] = row_at;
      end
      CMD_REFAB: begin
        for (int unsigned b = 0; b < BANKS_PER_RANK; b++)
          maint_until[rank][b] = latest(maint_until[rank][b], row_at + longint'(timing_active.rfc));
        refab_cycles[rank].push_back(cycle);
      end
      CMD_REFSB, CMD_RFM:
        for (int unsigned b = 0; b < BANKS_PER_RANK; b++)
          if (b % BANKS_PER_GROUP == bank % BANKS_PER_GROUP)
            maint_until[rank][b] = latest(maint_until[rank][b], row_at +
                (phy_cmd0_cmd == CMD_RFM ? longint'(timing_active.rfm) : longint'(timing_active.rfcsb)));
      CMD_DRFM: maint_until[rank][bank] = latest(maint_until[rank][bank], row_at + longint'(timing_active.drfm));
      default: ;
    endcase
  end

  if (phy_cmd1_valid && (phy_cmd1_cmd == CMD_RD || phy_cmd1_cmd == CMD_WR)) begin
    rank = phy_cmd1_rank;
    bank = phy_cmd1_bank;
    burst_end_at[rank] = column_at + 64'sd4 +
        longint'(phy_cmd1_cmd == CMD_RD ? timing_active.cl : timing_active.cwl);
    if (phy_cmd1_cmd == CMD_RD) begin
      rank_rd_at[rank] = column_at;
      group_rd_at[rank][bank/BANKS_PER_GROUP] = column_at;
      column_pre_bound[rank][bank] = latest(column_pre_bound[rank][bank], column_at + longint'(timing_active.rtp));
      foreach (act_waiting[rank][bank][i])
        if (act_waiting[rank][bank][i].row == act_row[rank][bank] &&
            act_waiting[rank][bank][i].col == phy_cmd1_col) begin
          act_waiting[rank][bank].delete(i);
          break;
        end
    end else begin
      column_pre_bound[rank][bank] = latest(column_pre_bound[rank][bank],
                                            column_at + longint'(timing_active.cwl) + 64'sd4 + longint'(timing_active.wr));
    end
    if (phy_cmd1_ap) begin
      act_open[rank][bank] = 0;
      pre_at[rank][bank] = latest(column_pre_bound[rank][bank],
                                  act_at[rank][bank] + longint'(timing_active.ras));
    end
  end

  if (phy_cmd0_valid) last_command_at = row_at;
  if (phy_cmd1_valid) last_command_at = latest(last_command_at, column_at);

  if (u_dut.desc_if.rd_valid)
    act_waiting[u_dut.desc_if.rd.rank][u_dut.desc_if.rd.bank].push_back(
        '{u_dut.desc_if.rd.row, u_dut.desc_if.rd.col, cycle + 4});
endtask

// Set by the top-bucket test, whose accounting runs on the same state
bit top_watch = 0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    foreach (act_waiting[r, b]) act_waiting[r][b].delete();
  end else begin
    if (act_watch) act_account();
    if (top_watch) top_account();
    act_update();
  end
end

function automatic void act_slots_clear();
  foreach (act_slots[r]) act_slots[r] = '{default: 0};
  foreach (refab_cycles[r]) refab_cycles[r].delete();
endfunction

function automatic void act_slots_report(string label);
  foreach (act_slots[r]) begin
    act_slots_t s = act_slots[r];
    $display("RESULT %s: rank %0d, %0d ACTs in %0d cycles; rank rules allowed an ACT in %0d cycles, %0d of them without one; of those, %0d had no closed ready bank with a waiting read, %0d had the row slot taken by another command, %0d had the command bus taken, %0d were free (%0d in gaps that ended with an ACT, %0d with a refresh, %0d at the end); %0d nCK of phase slip; %0.1f closed banks with a waiting read on average",
             label, r, s.acts, s.cycles, s.rank_open, s.rank_idle, s.no_ready_read,
             s.lost_row_slot, s.lost_command_bus,
             s.lost_free_before_act + s.lost_free_before_refresh + s.gap_free,
             s.lost_free_before_act, s.lost_free_before_refresh, s.gap_free, s.slip_nck,
             real'(s.ready_reads) / real'(s.cycles));
  end
endfunction

// Uniform random single-line reads at full load over a steady window
longint unsigned window_start;
longint unsigned window_end;

task automatic uniform_reads(int unsigned warmup, int unsigned window, output real lines_per_cycle);
  bit          stop = 0;
  int unsigned beats_at_start;
  fork
    begin
      while (!stop) begin
        while (u_axi.ar_backlog() > 8 && !stop) @(posedge clk);
        if (!stop) read_line(8'(rand32()), line_t'(rand32()));
      end
    end
    begin
      wait_cycles(warmup);
      beats_at_start = model.r_beats;
      act_slots_clear();
      window_start = cycle;
      act_watch = 1;
      wait_cycles(window);
      act_watch = 0;
      window_end = cycle;
      lines_per_cycle = real'(model.r_beats - beats_at_start) / real'(window);
      stop = 1;
    end
  join
  wait_quiet();
endtask

// Activation bound in lines per cycle from the programmed tFAW and tRRD_S
function automatic real activation_bound(timing_t timing);
  real per_rank = 4.0 / real'(timing.faw);
  if (1.0 / real'(timing.rrd_s) < per_rank) per_rank = 1.0 / real'(timing.rrd_s);
  return (RANKS * NCK_PER_CYCLE * per_rank > 1.0) ? 1.0 : RANKS * NCK_PER_CYCLE * per_rank;
endfunction

// Figure against the nominal refresh ceiling of the mode and the one of the window measured,
// then the ACT slots of each rank
function automatic void report_ceilings(string label, real percent, bit same_bank);
  string mode = "all-bank";
  real nominal = refresh_ceiling(timing_active, same_bank);
  real window = window_ceiling(timing_active);
  if (same_bank) mode = "same-bank";
  $display("RESULT %s: %0.1f%% of the bound is %0.1f%% of the %s refresh ceiling of %0.1f%% and %0.1f%% of the window's ceiling of %0.1f%% (%0d and %0d REFab in %0d cycles, tRFC %0d, tRC %0d, tREFI %0d nCK)",
           label, percent, 100.0 * percent / nominal, mode, nominal,
           100.0 * percent / window, window, refabs_in_window(0), refabs_in_window(1),
           window_end - window_start, timing_active.rfc, timing_active.rc, timing_active.refi);
  act_slots_report(label);
endfunction

task automatic test_perf_target1(bit same_bank);
  real   lines_per_cycle;
  real   percent;
  real   ceiling;
  string mode = same_bank ? "same-bank" : "all-bank";
  timing_t fine;

  watchdog_limit = 200_000;
  start(0);
  if (same_bank) set_refresh(1, 1, ref_postpone);
  init_phy();
  wait_recovered();

  // Same-bank mode runs at the fine-granularity interval tREFI2
  if (same_bank) begin
    fine = timing_active;
    fine.refi = timing_active.refi / 2;
    commit_timing(fine);
  end
  uniform_reads(3000, 24000, lines_per_cycle);

  percent = 100.0 * lines_per_cycle / activation_bound(timing_active);
  ceiling = 100.0 * 4.0 / (4.0 + real'(timing_active.rank_turn));
  $display(
      "TARGET target1 %0.1f%% of the activation bound, target 90%%, %0.1f%% of the 4/(4+tRANK) ceiling of %0.1f%%, refresh %s",
      percent, 100.0 * percent / ceiling, ceiling, mode);
  report_ceilings("perf_target1", percent, same_bank);
  if (percent < 90.0) fail($sformatf("target 1 at %0.1f%% is below the 90%% target", percent));
endtask

// Target 1 at a set whose activation bound lies below the data-bus ceiling: tFAW 64 and tRRD_S 16
// nCK give one ACT per 16 nCK per rank, half a line per cycle over both ranks. tRRD_L is raised
// to tRRD_S, because it may not be shorter.
localparam int unsigned ACTBOUND_FAW = 64;
localparam int unsigned ACTBOUND_RRD = 16;

// Refresh ceilings in percent of the activation bound. In all-bank mode a rank takes no ACT from
// its last ACT before a REFab, at least tRC before it, until tRFC after it, so each refresh costs
// tRC + tRFC less one ACT interval. Both ranks fall due in the same cycle, so in the nominal
// figure they are out together. The window figure takes the REFab cycles that were seen instead.
// In same-bank mode a REFsb closes one bank set while the other three sets take the rank's ACTs,
// and a REFsb does not count towards tRRD_S or tFAW, so only the data bus limits.
function automatic real rank_act_rate(timing_t timing);
  real per_nck = 4.0 / real'(timing.faw);
  if (1.0 / real'(timing.rrd_s) < per_nck) per_nck = 1.0 / real'(timing.rrd_s);
  return NCK_PER_CYCLE * per_nck;
endfunction

// Lines per cycle with both ranks or one rank taking ACTs; two ranks in turn pay tRANK per burst
function automatic real two_rank_rate(timing_t timing);
  real bus = 2.0 * NCK_PER_CYCLE / real'(latest(2 * (4 + timing.rank_turn), timing.ccd_s));
  return (activation_bound(timing) < bus) ? activation_bound(timing) : bus;
endfunction

function automatic real one_rank_rate(timing_t timing);
  real bus = real'(NCK_PER_CYCLE) / real'(latest(4, timing.ccd_s));
  return (rank_act_rate(timing) < bus) ? rank_act_rate(timing) : bus;
endfunction

function automatic real refresh_cost_nck(timing_t timing);
  return real'(timing.rc + timing.rfc) - real'(NCK_PER_CYCLE) / rank_act_rate(timing);
endfunction

function automatic real refresh_ceiling(timing_t timing, bit same_bank);
  real rate = two_rank_rate(timing);
  if (!same_bank) rate = rate * (1.0 - refresh_cost_nck(timing) / real'(timing.refi));
  return 100.0 * rate / activation_bound(timing);
endfunction

function automatic real window_ceiling(timing_t timing);
  longint unsigned lead = longint'((refresh_cost_nck(timing) - timing.rfc) / NCK_PER_CYCLE);
  longint unsigned trail = cycles_of(timing.rfc);
  real sum = 0.0;
  for (longint unsigned c = window_start; c < window_end; c++) begin
    int unsigned available = 0;
    for (int unsigned r = 0; r < RANKS; r++) begin
      bit out = 0;
      foreach (refab_cycles[r][i])
        if (c + lead >= refab_cycles[r][i] && c < refab_cycles[r][i] + trail) out = 1;
      if (!out) available++;
    end
    sum += (available == RANKS) ? two_rank_rate(timing) :
        (available == 0) ? 0.0 : one_rank_rate(timing);
  end
  return 100.0 * sum / real'(window_end - window_start) / activation_bound(timing);
endfunction

function automatic int unsigned refabs_in_window(int unsigned rank);
  int unsigned count = 0;
  foreach (refab_cycles[rank][i])
    if (refab_cycles[rank][i] >= window_start && refab_cycles[rank][i] < window_end) count++;
  return count;
endfunction

task automatic test_perf_target1_actbound(bit same_bank);
  real         lines_per_cycle;
  real         percent;
  real         ceiling;
  string       mode = same_bank ? "same-bank at tREFI2" : "all-bank";
  timing_t     slow;
  int unsigned refab_before;
  int unsigned refsb_before;
  int unsigned rfm_before;
  int unsigned drfm_before;

  watchdog_limit = 200_000;
  start(0);
  if (same_bank) set_refresh(1, 1, ref_postpone);
  init_phy();
  wait_recovered();

  slow = timing_active;
  slow.faw = ACTBOUND_FAW;
  slow.rrd_s = ACTBOUND_RRD;
  if (slow.rrd_l < ACTBOUND_RRD) slow.rrd_l = ACTBOUND_RRD;
  if (same_bank) slow.refi = timing_active.refi / 2;
  commit_timing(slow);
  wait_rfm_quiet();

  refab_before = u_dram.cnt_refab;
  refsb_before = u_dram.cnt_refsb;
  rfm_before = u_dram.cnt_rfm;
  drfm_before = u_dram.cnt_drfm;
  uniform_reads(3000, 24000, lines_per_cycle);

  percent = 100.0 * lines_per_cycle / activation_bound(timing_active);
  ceiling = refresh_ceiling(timing_active, same_bank);
  $display(
      "TARGET target1_actbound %0.1f%% of the activation bound of %0.3f lines per cycle (tFAW %0d, tRRD_S %0d nCK), target 90%%, %0.1f%% of the %s refresh ceiling of %0.1f%%",
      percent, activation_bound(timing_active), timing_active.faw, timing_active.rrd_s,
      100.0 * percent / ceiling, mode, ceiling);
  $display("RESULT perf_target1_actbound: %0.3f lines per cycle, %0d REFab, %0d REFsb, %0d RFM and %0d DRFM over the run",
           lines_per_cycle, u_dram.cnt_refab - refab_before, u_dram.cnt_refsb - refsb_before,
           u_dram.cnt_rfm - rfm_before, u_dram.cnt_drfm - drfm_before);
  report_ceilings("perf_target1_actbound", percent, same_bank);
  if (percent < 90.0)
    fail($sformatf("target 1 at the activation-bound set at %0.1f%% is below the 90%% target",
                   percent));
endtask

// One streamer (requester 0, upper rows) and random requesters (lower rows), with the
// random requesters' mean latency from ARVALID measured over a window
typedef struct {
  int unsigned cycles;
  int unsigned requesters;
  bit          streamer;
  int unsigned issue_pct;
  int unsigned outstanding;
  int unsigned stream_bursts;
} mix_t;

int unsigned stream_inflight_max;

// Reads outstanding at the AXI port per requester, from AR handshake to RLAST, sampled every cycle
int unsigned     ar_accepted [REQUESTERS];
longint unsigned mix_outstanding_sum [REQUESTERS];
int unsigned     mix_outstanding_max [REQUESTERS];
longint unsigned mix_samples;

always @(posedge clk)
  if (rst_n && s_axi_arvalid && s_axi_arready) ar_accepted[model.requester(s_axi_arid)]++;

task automatic latency_mix(mix_t mix, output real mean[REQUESTERS], output real stream_rate,
                           input int unsigned first_requester = 1);
  int unsigned     issued              [REQUESTERS];
  longint unsigned sum_start           [REQUESTERS];
  int unsigned     count_start         [REQUESTERS];
  int unsigned     beats_start;
  int unsigned     accepted_start      [REQUESTERS];
  longint unsigned begin_cycle = cycle;

  for (int r = 0; r < REQUESTERS; r++) begin
    issued[r] = model.lat_count[r] + model.outstanding_reads_of(r);
    sum_start[r] = model.lat_sum[r];
    count_start[r] = model.lat_count[r];
    accepted_start[r] = ar_accepted[r] - model.outstanding_reads_of(r);
    mix_outstanding_sum[r] = 0;
    mix_outstanding_max[r] = 0;
  end
  mix_samples = 0;
  beats_start = model.r_beats_by_req[0];

  while (cycle - begin_cycle < mix.cycles) begin
    if (mix.streamer && issued[0] - model.lat_count[0] < mix.stream_bursts) begin
      line_t page = line_t'(rand32()) | (line_t'(1) << 28);
      page[5:0] = 6'd0;
      u_axi.read(8'h08, line_addr(page), 8'd63);
      issued[0]++;
    end
    for (int unsigned r = first_requester; r <= mix.requesters; r++) begin
      if (issued[r] - model.lat_count[r] < mix.outstanding && rand_pct(mix.issue_pct)) begin
        line_t line = line_t'(rand32()) & ~(line_t'(1) << 28);
        read_line(8'(r) | 8'(rand_below(4) << 3), line);
        issued[r]++;
      end
    end
    @(posedge clk);
    #1;
    for (int r = 0; r < REQUESTERS; r++) begin
      int unsigned axi = (ar_accepted[r] - accepted_start[r]) - (model.lat_count[r] - count_start[r]);
      mix_outstanding_sum[r] += axi;
      if (axi > mix_outstanding_max[r]) mix_outstanding_max[r] = axi;
    end
    mix_samples++;
    if (mix.streamer) begin
      int unsigned inflight = u_mon.rd_upper_rows - model.r_beats_by_req[0];
      if (inflight > stream_inflight_max) stream_inflight_max = inflight;
    end
  end

  for (int r = 0; r < REQUESTERS; r++)
    mean[r] = (model.lat_count[r] == count_start[r]) ? 0.0 :
      real'(model.lat_sum[r] - sum_start[r]) / real'(model.lat_count[r] - count_start[r]);
  stream_rate = real'(model.r_beats_by_req[0] - beats_start) / real'(mix.cycles);
  wait_quiet(100_000);
endtask

// Target 2 load: the streamer at its limit of 16 read bursts of 4 KB outstanding, and each random
// requester keeping four single-line reads outstanding, with latency from ARVALID. At the burst
// limit seven random requesters would hold 112 lines in flight, which by Little's law alone puts
// their mean past twice the figure alone. Each random requester is measured alone first.
localparam int unsigned TARGET2_BURSTS = 16;
localparam int unsigned TARGET2_OUTSTANDING = 4;

task automatic test_perf_target2();
  mix_t mix = '{
      cycles: 4000,
      requesters: 1,
      streamer: 0,
      issue_pct: 100,
      outstanding: TARGET2_OUTSTANDING,
      stream_bursts: TARGET2_BURSTS
  };
  real alone[REQUESTERS];
  real mixed[REQUESTERS];
  real scratch[REQUESTERS];
  real rate;
  real worst = 0.0;
  real random_mean_min = 1.0e9;
  int unsigned random_max = 0;
  real stream_mean;
  string load_error = "";

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  wait_rfm_quiet();

  for (int unsigned r = 1; r < REQUESTERS; r++) begin
    mix.requesters = r;
    latency_mix(mix, scratch, rate, r);
    alone[r] = scratch[r];
  end
  mix.requesters = REQUESTERS - 1;
  mix.streamer = 1;
  mix.cycles = 16000;
  latency_mix(mix, mixed, rate);

  stream_mean = real'(mix_outstanding_sum[0]) / real'(mix_samples);
  for (int unsigned r = 1; r < REQUESTERS; r++) begin
    real outstanding = real'(mix_outstanding_sum[r]) / real'(mix_samples);
    if (outstanding < random_mean_min) random_mean_min = outstanding;
    if (mix_outstanding_max[r] > random_max) random_max = mix_outstanding_max[r];
    if (mixed[r] / alone[r] > worst) worst = mixed[r] / alone[r];
    $display("RESULT perf_target2: requester %0d mean %0.1f cycles alone, %0.1f loaded (%0.2fx), %0.2f reads outstanding on average, at most %0d",
             r, alone[r], mixed[r], mixed[r] / alone[r], outstanding, mix_outstanding_max[r]);
  end
  $display("RESULT perf_target2: streamer %0.2f bursts outstanding on average, at most %0d (limit %0d), %0.2f lines per cycle",
           stream_mean, mix_outstanding_max[0], TARGET2_BURSTS, rate);
  $display(
      "TARGET target2 worst random requester at %0.2fx its own latency alone, target 2.0x (streamer at %0d bursts of 4 KB outstanding, %0d reads outstanding per random requester, from ARVALID)",
      worst, TARGET2_BURSTS, TARGET2_OUTSTANDING);

  // The load must be the stated one, or the figure says nothing about the target
  if (mix_outstanding_max[0] != TARGET2_BURSTS || stream_mean < real'(TARGET2_BURSTS) - 1.0)
    load_error = $sformatf("streamer at %0.2f bursts outstanding on average, at most %0d",
                           stream_mean, mix_outstanding_max[0]);
  else if (random_max != TARGET2_OUTSTANDING || random_mean_min < real'(TARGET2_OUTSTANDING) - 0.5)
    load_error = $sformatf("a random requester at %0.2f reads outstanding on average, at most %0d",
                           random_mean_min, random_max);
  if (load_error != "") fail({"target 2 load differs from the stated one: ", load_error});
  else if (worst > 2.0) fail($sformatf("target 2 at %0.2fx is above the 2.0x target", worst));
endtask

// Target 3 at the lowest post level without saturation in normal mode at a window of 64
// refreshes: W = floor((69 x 9360 - 64 x 708) / 116) + 1 = 5177 ACTs, and floor((W - 1) / 17) + 2 =
// 306. Other hammer registers keep their reset values.
localparam logic [11:0] POST_LEVEL_OFFSET = 12'h0C8;
localparam int unsigned TARGET3_POST_LEVEL = 306;
localparam int unsigned TARGET3_WINDOW_LOG2 = 6;

task automatic test_perf_target3();
  real with_rfm;
  real without_rfm;
  real cost;
  logic [31:0] ctrl;
  logic [31:0] drfm_cfg;
  int unsigned rfm_base;
  int unsigned drfm_base;

  watchdog_limit = 200_000;
  start(0);
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_RFM_ENABLE] = 1'b0;
  ctrl[CTRL_DRFM_ENABLE] = 1'b0;
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  init_phy();
  wait_recovered();
  uniform_reads(3000, 20000, without_rfm);

  // A reset with the DRAM initialized would start the hammer guard, whose DRFM after every ACT
  // is not the steady-state cost that target 3 measures
  cold_start(0);
  reg_write(POST_LEVEL_OFFSET, TARGET3_POST_LEVEL);
  reg_read(REG_DRFM_CFG, drfm_cfg);
  drfm_cfg[3:0] = 4'(TARGET3_WINDOW_LOG2);
  reg_write(REG_DRFM_CFG, drfm_cfg);
  reg_expect(POST_LEVEL_OFFSET, TARGET3_POST_LEVEL, 32'h000F_FFFF, "POST_LEVEL for target 3");
  init_phy();
  wait_recovered();
  wait_rfm_quiet();
  rfm_base  = u_dram.cnt_rfm;
  drfm_base = u_dram.cnt_drfm;
  uniform_reads(3000, 20000, with_rfm);
  cost = 100.0 * (without_rfm - with_rfm) / without_rfm;
  $display(
      "TARGET target3 RFM and DRFM cost %0.2f%% of target 1 throughput, target under 4%% (POST_LEVEL %0d, WINDOW_LOG2 %0d, normal mode, %0d RFM, %0d DRFM)",
      cost, TARGET3_POST_LEVEL, TARGET3_WINDOW_LOG2, u_dram.cnt_rfm - rfm_base,
      u_dram.cnt_drfm - drfm_base);
  if (u_dram.cnt_rfm - rfm_base + u_dram.cnt_drfm - drfm_base == 0)
    fail("no RFM or DRFM was issued, so their cost was not measured");
  if (cost >= 4.0) fail($sformatf("target 3 cost %0.2f%% is not under the 4%% target", cost));
endtask
