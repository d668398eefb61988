// Behavioral DDR5 channel and PHY for the top-level testbench. It stores every line per device,
// returns reads at the programmed latency and checks each slot command against the timing rules.
// A pair of commands is judged by the timing set in force at the first of them, so a pair across
// a timing commit is judged by the old set.
//
// The model stands for the DRAM and the PHY, which a controller reset does not touch. Its state is
// set at power-on (construction, or power_on() from a testbench) and rst_n never clears it: open
// rows, timing history, reads and writes in flight, refresh counts and victim counts all carry
// across a reset. rst_n is only watched, to flag command valids during reset and to widen the
// refresh bound as the reset rules of the specification allow.
//
// Row-hammer oracle, after the row-hammer accounting of the specification:
//   Every ACT of row r adds one to the victim count of rows r-1 and r+1 of its bank (rows 0 and
//   65535 have one neighbour). A victim count returns to zero when its row is refreshed.
//   Each bank counts its refreshes from 0 at the rise of phy_init_done, REFab of its rank and
//   REFsb of its set alike, and the count runs on across refresh-mode changes and controller
//   resets. A rise of phy_init_done also returns every victim count to zero. Its k-th
//   refresh (k = 0, 1, ...) covers rows n*(k mod R) to n*(k mod R)+n-1, with R and n of the mode
//   in force at that refresh: R = 8192 and n = 8 in all-bank mode, R = 16384 and n = 4 in
//   same-bank mode. A rank refreshes with REFab in all-bank mode and with REFsb in same-bank
//   mode, so the command itself tells the mode in force, whatever set_refresh() last said.
//   A DRFM of row r refreshes rows r-1 and r+1 of its bank. RFM refreshes no row.
//   The victim limit T comes from set_victim_limit() and holds across every restart (mode or
//   window change, controller reset), as the hammer guard of the specification requires.
//   max_victim_count is the largest count reached in the run, victims_over_limit counts every
//   step of a count past T, and the final report gives both against T.

// The posedge process is behavioral bookkeeping and updates its state with blocking assignments,
// and only the two outputs are nonblocking. State is initialized at its declaration so that
// testbench calls at time 0 already see the defaults. The API takes 32-bit integers and uses only
// their low bits. The channel class is part of the model and lives in its file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module oxl_dram_model
  import oxl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  phy_init_done,
    input  logic                  phy_cmd0_valid,
    input  logic [           3:0] phy_cmd0_cmd,
    input  logic [    RANK_W-1:0] phy_cmd0_rank,
    input  logic [    BANK_W-1:0] phy_cmd0_bank,
    input  logic [     ROW_W-1:0] phy_cmd0_row,
    input  logic [     COL_W-1:0] phy_cmd0_col,
    input  logic                  phy_cmd0_ap,
    input  logic [   PHASE_W-1:0] phy_cmd0_phase,
    input  logic                  phy_cmd1_valid,
    input  logic [           3:0] phy_cmd1_cmd,
    input  logic [    RANK_W-1:0] phy_cmd1_rank,
    input  logic [    BANK_W-1:0] phy_cmd1_bank,
    input  logic [     ROW_W-1:0] phy_cmd1_row,
    input  logic [     COL_W-1:0] phy_cmd1_col,
    input  logic                  phy_cmd1_ap,
    input  logic [   PHASE_W-1:0] phy_cmd1_phase,
    input  logic                  phy_wr_valid,
    input  logic [PHY_DATA_W-1:0] phy_wr_data,
    output logic                  phy_rd_valid,
    output logic [PHY_DATA_W-1:0] phy_rd_data
);

  localparam int unsigned BANK_SETS = BANKS_PER_GROUP;
  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned ROW_PERIOD_ALL_BANK = 8192;
  localparam int unsigned ROW_PERIOD_SAME_BANK = 16384;
  localparam longint RECOVERY_NCK = 4095;
  localparam longint RECOVERY_MARGIN_NCK = 512;
  localparam int unsigned RESET_OWED_START = 16;
  localparam int unsigned SWAPS_KEPT = 8;
  localparam int unsigned DEV_WORD_W = BEATS * SYM_W;
  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [11:0] REG_CTRL_OFFSET = 12'h004;
  localparam logic [11:0] REG_REF_CFG_OFFSET = 12'h030;
  localparam int unsigned POSTPONE_RESET = 4;
  localparam logic [11:0] REG_RAA_CFG_OFFSET = 12'h034;
  localparam int unsigned RAA_MAX = 1023;
  localparam int unsigned RAAIMT_RESET = 64;
  localparam int unsigned RAAMMT_RESET = 192;
  localparam longint RAA_WRITE_SETTLE = 4;

  typedef logic [LINE_ADDR_W-1:0] line_key_t;
  typedef logic [DEV_WORD_W-1:0] dev_word_t;
  typedef logic [PHY_DATA_W-1:0] line_t;

  typedef struct packed {
    logic               valid;
    logic [3:0]         cmd;
    logic [RANK_W-1:0]  rank;
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic               ap;
    logic [PHASE_W-1:0] phase;
  } slot_t;

  typedef struct packed {
    int unsigned violations;
    int unsigned commands;
    int unsigned act;
    int unsigned rd;
    int unsigned wr;
    int unsigned pre;
    int unsigned refab;
    int unsigned refsb;
    int unsigned rfm;
    int unsigned drfm;
    int unsigned bus_nck;
    int unsigned max_victim;
    int unsigned over_limit;
    int unsigned pre_closed;
    int unsigned resets;
  } stats_t;

  // One observed command. For an auto-precharge the record is the column command itself with
  // implied set and t moved to the precharge time.
  typedef struct packed {
    logic               valid;
    logic               implied;
    cmd_e               cmd;
    logic [RANK_W-1:0]  rank;
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic               ap;
    logic               slot;
    logic [PHASE_W-1:0] phase;
    longint             cycle;
    longint             t;
  } rec_t;

  typedef struct packed {
    longint  lo_t;
    longint  hi_t;
    timing_t old_set;
    timing_t new_set;
    timing_t low_set;
  } swap_t;

  typedef struct packed {int unsigned count;} victim_t;

  typedef struct packed {
    longint      cycle;
    logic [11:0] offset;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_event_t;

  typedef struct packed {
    longint    due;
    longint    snap_at;
    line_key_t key;
    logic      rank;
    logic      have;
    line_t     data;
  } rd_entry_t;

  typedef struct packed {
    longint    due;
    line_key_t key;
    rec_t      wr;
  } wr_entry_t;

  class oxl_dram_channel;

    // Pins of the current cycle
    bit init_done = 1'b0;
    bit wr_valid = 1'b0;
    line_t wr_data = '0;

    // Counters and results
    int unsigned violations = 0;
    int unsigned cnt_commands = 0;
    int unsigned cnt_act = 0;
    int unsigned cnt_rd = 0;
    int unsigned cnt_wr = 0;
    int unsigned cnt_pre = 0;
    int unsigned cnt_refab = 0;
    int unsigned cnt_refsb = 0;
    int unsigned cnt_rfm = 0;
    int unsigned cnt_drfm = 0;
    int unsigned cnt_bus_nck = 0;
    int unsigned max_victim_count = 0;
    int unsigned victims_over_limit = 0;
    int unsigned cnt_pre_closed = 0;
    int unsigned cnt_resets = 0;
    int unsigned max_victim_rank = 0;
    int unsigned max_victim_bank = 0;
    int unsigned max_victim_row = 0;
    int unsigned violation_count[string];
    string last_violation = "";

    // Configuration
    timing_t tim_active = TIMING_DEFAULT;
    timing_t tim_next = TIMING_DEFAULT;
    timing_t tim = TIMING_DEFAULT;
    bit timing_changing = 1'b0;
    longint change_begin_cycle = 0;

    // Swaps of the set, oldest first, for rules_of()
    swap_t swaps[$];
    bit reset_seen = 1'b0;
    bit init_seen = 1'b0;
    int unsigned rd_latency = 16;
    bit ref_enable = 1'b1;
    bit ref_same_bank = 1'b0;
    int unsigned ref_postpone = 4;
    int unsigned victim_limit = 0;

    // Fault injection
    bit dead[RANKS][DEVICES];
    bit stray_pending = 1'b0;
    bit drop_pending = 1'b0;
    logic [31:0] lfsr = 32'h1;

    // Storage, one 64-bit word per device and line
    dev_word_t mem[DEVICES][line_key_t];

    // Bank and rank state
    longint cycle = 0;
    bit bank_open[RANKS][BANKS_PER_RANK];
    logic [ROW_W-1:0] open_row[RANKS][BANKS_PER_RANK];
    rec_t last_act[RANKS][BANKS_PER_RANK];
    rec_t last_pre[RANKS][BANKS_PER_RANK];
    rec_t last_rd[RANKS][BANKS_PER_RANK];
    rec_t last_wr[RANKS][BANKS_PER_RANK];
    rec_t last_drfm[RANKS][BANKS_PER_RANK];
    rec_t group_act[RANKS][BANK_GROUPS];
    rec_t group_rd[RANKS][BANK_GROUPS];
    rec_t group_wr[RANKS][BANK_GROUPS];
    rec_t faw_ring[RANKS][FAW_DEPTH];
    int unsigned faw_ptr[RANKS];
    rec_t last_refab[RANKS];
    rec_t last_refsb_any[RANKS];
    rec_t last_refsb[RANKS][BANK_SETS];
    rec_t last_rfm[RANKS][BANK_SETS];
    rec_t last_rd_any;
    rec_t last_bus;
    rec_t burst_cmd[RANKS];
    longint burst_start[RANKS];
    longint burst_end[RANKS];

    // Data in flight
    rd_entry_t rd_queue[$];
    wr_entry_t wr_queue[$];

    // Refresh bound. The grace window covers a reset, the recovery wait after it and the time to
    // pay the first owed refresh, and refresh_extra holds what the resets added to the bound.
    // reset_owed is the owed count when the last reset began, and window_ticks counts the ticks
    // from then to the end of its recovery wait.
    bit ref_started = 1'b0;
    longint ref_next_tick = 0;
    longint ref_last_tick = 0;
    longint ref_interval = 1;
    int unsigned ref_ticks = 0;
    int unsigned paid_all[RANKS];
    int unsigned paid_set[RANKS][BANK_SETS];
    int unsigned refsb_next[RANKS];
    bit refsb_any_set[RANKS];
    bit in_reset = 1'b0;
    bit in_grace = 1'b0;
    longint grace_end = 0;
    longint recovery_end = 0;
    int unsigned window_ticks = 0;
    longint reset_owed[RANKS];
    int unsigned refresh_extra[RANKS];

    // Refresh as the controller counts it. The bench reports every APB write that the register
    // block takes, with the last cycle of its access phase, and its effect starts in the cycle
    // after. exact_known falls when a due cycle may lie in the window of a tREFI swap, because the
    // interval that starts at it may then take either tREFI, and it rises again at the next
    // restart of the timer. While REF_ENABLE holds 0 the timer is held (exact_held) from the
    // last cycle it counted, and the set moves the next due cycle on by the cycles it was held.
    bit reg_ref_enable = 1'b1;
    bit reg_same_bank = 1'b0;
    int unsigned reg_postpone = 4;
    longint ref_clear_cycle = -16;
    bit exact_held = 1'b0;
    longint exact_hold_from = 0;
    reg_event_t reg_events[$];
    bit reset_with_init = 1'b0;
    // A stream that is not a controller's, such as the self-test's timing streams, turns these
    // checks off with set_exact_checks(0) before phy_init_done rises.
    bit exact_enabled = 1'b1;
    bit exact_on = 1'b0;
    bit exact_known = 1'b0;
    longint exact_next_nck = 0;
    longint exact_refi = longint'(TIMING_DEFAULT.refi);
    longint exact_refi_next = 0;
    longint exact_last_due = -1;
    longint exact_ticks = 0;
    longint exact_base[RANKS];
    int unsigned exact_paid[RANKS][BANK_SETS];
    longint exact_run_start[RANKS];
    bit exact_armed[RANKS];
    bit exact_same_bank[RANKS];
    bit blocked[RANKS][BANK_SETS];
    longint blocked_since[RANKS][BANK_SETS];

    // RAA counters as the controller keeps them. A refresh or RFM within two cycles of a write
    // that changes RAAIMT may take either value, so the rank's counts are then unknown until the
    // next reset. ACTs within RAA_WRITE_SETTLE cycles of a write of RAA_CFG or RFM_ENABLE are
    // not judged, because the block follows the new value one cycle late.
    int unsigned raa[RANKS][BANKS_PER_RANK];
    bit raa_known[RANKS];
    bit reg_rfm_enable = 1'b1;
    int unsigned reg_raaimt = RAAIMT_RESET;
    int unsigned reg_raammt = RAAMMT_RESET;
    longint raa_write_cycle = -16;
    longint raaimt_write_cycle = -16;

    // Hammer oracle state
    victim_t victim[RANKS*BANKS_PER_RANK][int unsigned];
    int unsigned bank_refreshes[RANKS*BANKS_PER_RANK];

    // Testbench API

    function timing_t timing_max(timing_t a, timing_t b);
      timing_t m;
      m.cl        = (a.cl > b.cl) ? a.cl : b.cl;
      m.cwl       = (a.cwl > b.cwl) ? a.cwl : b.cwl;
      m.rcd       = (a.rcd > b.rcd) ? a.rcd : b.rcd;
      m.rp        = (a.rp > b.rp) ? a.rp : b.rp;
      m.ras       = (a.ras > b.ras) ? a.ras : b.ras;
      m.rc        = (a.rc > b.rc) ? a.rc : b.rc;
      m.rrd_s     = (a.rrd_s > b.rrd_s) ? a.rrd_s : b.rrd_s;
      m.rrd_l     = (a.rrd_l > b.rrd_l) ? a.rrd_l : b.rrd_l;
      m.ccd_s     = (a.ccd_s > b.ccd_s) ? a.ccd_s : b.ccd_s;
      m.ccd_l     = (a.ccd_l > b.ccd_l) ? a.ccd_l : b.ccd_l;
      m.faw       = (a.faw > b.faw) ? a.faw : b.faw;
      m.wtr_s     = (a.wtr_s > b.wtr_s) ? a.wtr_s : b.wtr_s;
      m.wtr_l     = (a.wtr_l > b.wtr_l) ? a.wtr_l : b.wtr_l;
      m.rtp       = (a.rtp > b.rtp) ? a.rtp : b.rtp;
      m.wr        = (a.wr > b.wr) ? a.wr : b.wr;
      m.rtw       = (a.rtw > b.rtw) ? a.rtw : b.rtw;
      m.rank_turn = (a.rank_turn > b.rank_turn) ? a.rank_turn : b.rank_turn;
      m.rfc       = (a.rfc > b.rfc) ? a.rfc : b.rfc;
      m.rfcsb     = (a.rfcsb > b.rfcsb) ? a.rfcsb : b.rfcsb;
      m.rfm       = (a.rfm > b.rfm) ? a.rfm : b.rfm;
      m.drfm      = (a.drfm > b.drfm) ? a.drfm : b.drfm;
      m.refi      = (a.refi > b.refi) ? a.refi : b.refi;
      return m;
    endfunction

    function timing_t timing_min(timing_t a, timing_t b);
      timing_t m;
      m.cl        = (a.cl < b.cl) ? a.cl : b.cl;
      m.cwl       = (a.cwl < b.cwl) ? a.cwl : b.cwl;
      m.rcd       = (a.rcd < b.rcd) ? a.rcd : b.rcd;
      m.rp        = (a.rp < b.rp) ? a.rp : b.rp;
      m.ras       = (a.ras < b.ras) ? a.ras : b.ras;
      m.rc        = (a.rc < b.rc) ? a.rc : b.rc;
      m.rrd_s     = (a.rrd_s < b.rrd_s) ? a.rrd_s : b.rrd_s;
      m.rrd_l     = (a.rrd_l < b.rrd_l) ? a.rrd_l : b.rrd_l;
      m.ccd_s     = (a.ccd_s < b.ccd_s) ? a.ccd_s : b.ccd_s;
      m.ccd_l     = (a.ccd_l < b.ccd_l) ? a.ccd_l : b.ccd_l;
      m.faw       = (a.faw < b.faw) ? a.faw : b.faw;
      m.wtr_s     = (a.wtr_s < b.wtr_s) ? a.wtr_s : b.wtr_s;
      m.wtr_l     = (a.wtr_l < b.wtr_l) ? a.wtr_l : b.wtr_l;
      m.rtp       = (a.rtp < b.rtp) ? a.rtp : b.rtp;
      m.wr        = (a.wr < b.wr) ? a.wr : b.wr;
      m.rtw       = (a.rtw < b.rtw) ? a.rtw : b.rtw;
      m.rank_turn = (a.rank_turn < b.rank_turn) ? a.rank_turn : b.rank_turn;
      m.rfc       = (a.rfc < b.rfc) ? a.rfc : b.rfc;
      m.rfcsb     = (a.rfcsb < b.rfcsb) ? a.rfcsb : b.rfcsb;
      m.rfm       = (a.rfm < b.rfm) ? a.rfm : b.rfm;
      m.drfm      = (a.drfm < b.drfm) ? a.drfm : b.drfm;
      m.refi      = (a.refi < b.refi) ? a.refi : b.refi;
      return m;
    endfunction

    // A set given outright replaces the history, so every earlier command is judged by it too
    function void set_timing(timing_t t);
      longint prior_refi;
      prior_refi = longint'(tim_active.refi);
      tim_active = t;
      swaps.delete();
      tim = timing_changing ? timing_min(tim_active, tim_next) : tim_active;
      if (timing_changing) retime_refresh(prior_refi, longint'(timing_max(tim_active, tim_next).refi));
      else retime_refresh(prior_refi, longint'(t.refi));
    endfunction

    // Between begin and end the current command is judged by the smaller of the old and new
    // value, because the model cannot see the cycle in which the controller swaps its set, so the
    // window checks less, never falsely.
    function void begin_timing_change(timing_t t);
      tim_next = t;
      timing_changing = 1'b1;
      change_begin_cycle = cycle;
      tim = timing_min(tim_active, tim_next);
      retime_refresh(longint'(tim_active.refi), longint'(timing_max(tim_active, tim_next).refi));
    endfunction

    // The swap fell after the commands of cycle swap_after (the bench saw COMMIT at 1 later than
    // that) and before this call. With swap_after left out it fell after begin_timing_change(),
    // or at any earlier time when both calls come in one cycle.
    function void end_timing_change(longint swap_after = -1);
      longint prior_refi;
      swap_t  swap;
      prior_refi = longint'(tim_active.refi);
      if (timing_changing) begin
        swap.old_set = tim_active;
        swap.new_set = tim_next;
        swap.low_set = timing_min(tim_active, tim_next);
        swap.hi_t   = cycle * NCK_PER_CYCLE;
        if (swap_after >= 0) swap.lo_t = (swap_after + 1) * NCK_PER_CYCLE;
        else if (cycle == change_begin_cycle) swap.lo_t = 0;
        else swap.lo_t = change_begin_cycle * NCK_PER_CYCLE;
        if (swap.lo_t > swap.hi_t) swap.lo_t = swap.hi_t;
        swaps.push_back(swap);
        if (swaps.size() > SWAPS_KEPT) void'(swaps.pop_front());
        tim_active = tim_next;
      end
      timing_changing = 1'b0;
      tim = tim_active;
      retime_refresh(prior_refi, longint'(tim_active.refi));
      exact_swap((swap_after >= 0) ? swap_after + 1 : (cycle == change_begin_cycle) ? 0 :
                 change_begin_cycle, cycle, longint'(tim_active.refi));
    endfunction

    // The set that judges a pair of commands is the one in force at the first of them. A first
    // command inside a swap window, or after the start of a change still open, takes the smaller
    // of the two sets.
    function timing_t rules_of(rec_t prior);
      if (timing_changing && prior.t >= change_begin_cycle * NCK_PER_CYCLE) return tim;
      for (int k = swaps.size() - 1; k >= 0; k--) begin
        if (prior.t >= swaps[k].hi_t) return swaps[k].new_set;
        if (prior.t >= swaps[k].lo_t) return swaps[k].low_set;
      end
      return (swaps.size() != 0) ? swaps[0].old_set : tim_active;
    endfunction

    function void set_rd_latency(int unsigned cycles);
      int unsigned least;
      least = (int'(tim.cl) + BURST_NCK + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
      if (cycles < least) begin
        $display("%%Warning: DRAM model: read latency %0d is below ceil((CL + 4) / 4) = %0d",
                 cycles, least);
      end
      if (cycles == 0) begin
        $display("%%Warning: DRAM model: read latency 0 cannot be served, using 1");
        cycles = 1;
      end
      rd_latency = cycles;
    endfunction

    // Enabling refresh after it was off restarts the count at the next cycle with phy_init_done.
    function void set_refresh(bit enable, bit same_bank, int unsigned postpone);
      if (enable && !ref_enable) ref_started = 1'b0;
      ref_enable = enable;
      ref_same_bank = same_bank;
      ref_postpone = postpone;
    endfunction

    function void set_victim_limit(int unsigned n);
      victim_limit = n;
    endfunction

    function void set_exact_checks(bit on);
      exact_enabled = on;
      if (!on) exact_on = 1'b0;
    endfunction

    function void set_dead_device(int unsigned rank, int unsigned dev, bit is_dead);
      dead[rank][dev] = is_dead;
    endfunction

    function void inject_stray_valid();
      stray_pending = 1'b1;
    endfunction

    function void drop_next_return();
      drop_pending = 1'b1;
    endfunction

    function line_key_t line_key(int unsigned rank, int unsigned bank, int unsigned row,
                                 int unsigned col);
      line_key_t key;
      key = {rank[RANK_W-1:0], bank[BANK_W-1:0], row[ROW_W-1:0], col[COL_W-1:0]};
      return key;
    endfunction

    function void store_line(line_key_t key, line_t data);
      for (int d = 0; d < DEVICES; d++) begin
        dev_word_t word;
        for (int b = 0; b < BEATS; b++) word[b*SYM_W+:SYM_W] = data[b*BEAT_W+d*SYM_W+:SYM_W];
        mem[d][key] = word;
      end
    endfunction

    function line_t stored_line(line_key_t key);
      line_t data;
      data = '0;
      for (int d = 0; d < DEVICES; d++) begin
        if (mem[d].exists(key)) begin
          for (int b = 0; b < BEATS; b++)
          data[b*BEAT_W+d*SYM_W+:SYM_W] = mem[d][key][b*SYM_W+:SYM_W];
        end
      end
      return data;
    endfunction

    function void poke(int unsigned rank, int unsigned bank, int unsigned row, int unsigned col,
                       line_t raw);
      store_line(line_key(rank, bank, row, col), raw);
    endfunction

    function line_t peek(int unsigned rank, int unsigned bank, int unsigned row, int unsigned col);
      return stored_line(line_key(rank, bank, row, col));
    endfunction

    function void corrupt_symbols(int unsigned rank, int unsigned bank, int unsigned row,
                                  int unsigned col, line_t xor_mask);
      line_key_t key;
      key = line_key(rank, bank, row, col);
      store_line(key, stored_line(key) ^ xor_mask);
    endfunction

    function void final_report();
      $display("DRAM model: %0d commands, %0d violations", cnt_commands, violations);
      $display(
          "DRAM model: ACT %0d, RD %0d, WR %0d, PRE %0d, REFab %0d, REFsb %0d, RFM %0d, DRFM %0d, data bus busy %0d nCK",
          cnt_act, cnt_rd, cnt_wr, cnt_pre, cnt_refab, cnt_refsb, cnt_rfm, cnt_drfm, cnt_bus_nck);
      $display("DRAM model: %0d PRE to closed banks, %0d controller resets", cnt_pre_closed,
               cnt_resets);
      $display(
          "DRAM model: victim limit T %0d, max victim count %0d (r%0d b%0d row 0x%04h), %0d steps over the limit",
          victim_limit, max_victim_count, max_victim_rank, max_victim_bank, max_victim_row,
          victims_over_limit);
      foreach (violation_count[rule]) begin
        $display("DRAM model: %0d violations of %s", violation_count[rule], rule);
      end
    endfunction

    // Pseudo-random bytes

    function logic [7:0] lfsr_byte();
      for (int i = 0; i < 8; i++) lfsr = (lfsr >> 1) ^ (lfsr[0] ? LFSR_TAPS : 32'h0);
      return lfsr[7:0];
    endfunction

    function line_t junk_line();
      line_t data;
      for (int i = 0; i < PHY_DATA_W / 8; i++) data[i*8+:8] = lfsr_byte();
      return data;
    endfunction

    function line_t read_line(line_key_t key, int unsigned rank);
      line_t data;
      data = stored_line(key);
      for (int d = 0; d < DEVICES; d++) begin
        if (dead[rank][d]) begin
          for (int b = 0; b < BEATS; b++) data[b*BEAT_W+d*SYM_W+:SYM_W] = lfsr_byte();
        end
      end
      return data;
    endfunction

    // Reporting

    function string cmd_name(cmd_e c);
      case (c)
        CMD_NOP:   return "NOP";
        CMD_ACT:   return "ACT";
        CMD_RD:    return "RD";
        CMD_WR:    return "WR";
        CMD_PRE:   return "PRE";
        CMD_REFAB: return "REFab";
        CMD_REFSB: return "REFsb";
        CMD_RFM:   return "RFM";
        CMD_DRFM:  return "DRFM";
        default:   return $sformatf("code %0d", c);
      endcase
    endfunction

    function string describe(rec_t r);
      string fields;
      if (!r.valid) return "no earlier command";
      case (r.cmd)
        CMD_ACT, CMD_DRFM: fields = $sformatf(" r%0d b%0d row 0x%04h", r.rank, r.bank, r.row);
        CMD_RD, CMD_WR: begin
          fields = $sformatf(" r%0d b%0d col %0d", r.rank, r.bank, r.col);
          if (r.ap) fields = {fields, " ap"};
        end
        CMD_PRE: fields = $sformatf(" r%0d b%0d", r.rank, r.bank);
        CMD_REFSB, CMD_RFM: fields = $sformatf(" r%0d set %0d", r.rank, r.bank[BA_W-1:0]);
        default: fields = $sformatf(" r%0d", r.rank);
      endcase
      if (r.implied) begin
        return $sformatf(
            "auto-precharge of %s%s (cycle %0d phase %0d) at nCK %0d",
            cmd_name(
                r.cmd
            ),
            fields,
            r.cycle,
            r.phase,
            r.t
        );
      end
      return $sformatf(
          "%s%s in slot %0d at cycle %0d phase %0d (nCK %0d)",
          cmd_name(
              r.cmd
          ),
          fields,
          r.slot,
          r.cycle,
          r.phase,
          r.t
      );
    endfunction

    function void flag(string rule, string what);
      violations++;
      last_violation = rule;
      if (violation_count.exists(rule)) violation_count[rule]++;
      else violation_count[rule] = 1;
      $display("%%Error: DRAM model cycle %0d (time %0t): %s: %s", cycle, $time, rule, what);
    endfunction

    function void violation(string rule, rec_t now, rec_t prior, string detail);
      flag(rule, $sformatf("%s after %s%s", describe(now), describe(prior), detail));
    endfunction

    function void need_gap(string rule, rec_t now, rec_t prior, int gap);
      if (prior.valid && (now.t - prior.t < longint'(gap))) begin
        violation(rule, now, prior, $sformatf(", %0d nCK apart, minimum %0d", now.t - prior.t, gap
                  ));
      end
    endfunction

    // Power-on state. Memory contents and statistics are kept, so a testbench can power the
    // channel up again between scenarios and still compare against its own shadow.
    function void power_on();
      rec_t empty;
      empty = '0;
      for (int r = 0; r < RANKS; r++) begin
        for (int b = 0; b < BANKS_PER_RANK; b++) begin
          bank_open[r][b] = 1'b0;
          open_row[r][b]  = '0;
          last_act[r][b]  = empty;
          last_pre[r][b]  = empty;
          last_rd[r][b]   = empty;
          last_wr[r][b]   = empty;
          last_drfm[r][b] = empty;
          victim[r*BANKS_PER_RANK+b].delete();
          bank_refreshes[r*BANKS_PER_RANK+b] = 0;
        end
        for (int g = 0; g < BANK_GROUPS; g++) begin
          group_act[r][g] = empty;
          group_rd[r][g]  = empty;
          group_wr[r][g]  = empty;
        end
        for (int i = 0; i < FAW_DEPTH; i++) faw_ring[r][i] = empty;
        for (int s = 0; s < BANK_SETS; s++) begin
          last_refsb[r][s] = empty;
          last_rfm[r][s]   = empty;
          paid_set[r][s]   = 0;
        end
        faw_ptr[r] = 0;
        last_refab[r] = empty;
        last_refsb_any[r] = empty;
        burst_cmd[r] = empty;
        burst_start[r] = 0;
        burst_end[r] = 0;
        paid_all[r] = 0;
        refsb_next[r] = 0;
        refsb_any_set[r] = 1'b0;
        refresh_extra[r] = 0;
        reset_owed[r] = 0;
      end
      window_ticks = 0;
      recovery_end = 0;
      for (int r = 0; r < RANKS; r++) begin
        raa_known[r] = 1'b1;
        for (int b = 0; b < BANKS_PER_RANK; b++) raa[r][b] = 0;
      end
      last_rd_any = empty;
      last_bus = empty;
      rd_queue.delete();
      wr_queue.delete();
      ref_started = 1'b0;
      ref_ticks = 0;
      in_reset = 1'b0;
      in_grace = 1'b0;
      init_seen = 1'b0;
      reset_seen = 1'b0;
      stray_pending = 1'b0;
      drop_pending = 1'b0;
    endfunction

    function new();
      for (int r = 0; r < RANKS; r++) begin
        for (int d = 0; d < DEVICES; d++) dead[r][d] = 1'b0;
      end
      power_on();
    endfunction

    // Hammer oracle

    // Initialization discards the data, so every victim count and refresh count starts again
    function void dram_initialized();
      foreach (bank_refreshes[i]) begin
        victim[i].delete();
        bank_refreshes[i] = 0;
      end
    endfunction

    function void victim_clear(int unsigned index, longint row);
      if (row >= 0 && row < longint'(ROWS)) victim[index].delete(int'(row));
    endfunction

    function void hammer_act(int unsigned rank, int unsigned bank, int unsigned row);
      int unsigned index;
      index = rank * BANKS_PER_RANK + bank;
      for (int side = -1; side <= 1; side += 2) begin
        longint v;
        v = longint'(row) + longint'(side);
        if (v >= 0 && v < longint'(ROWS)) begin
          victim_t entry;
          int unsigned limit;
          if (victim[index].exists(int'(v))) entry = victim[index][int'(v)];
          else entry.count = 0;
          entry.count++;
          victim[index][int'(v)] = entry;
          if (entry.count > max_victim_count) begin
            max_victim_count = entry.count;
            max_victim_rank  = rank;
            max_victim_bank  = bank;
            max_victim_row   = int'(v);
          end
          limit = victim_limit;
          if (victim_limit != 0 && entry.count == limit + 1) victims_over_limit++;
        end
      end
    endfunction

    function void hammer_periodic(int unsigned rank, int unsigned bank, bit same_bank);
      int unsigned index;
      int unsigned period;
      int unsigned rows;
      int unsigned base;
      index  = rank * BANKS_PER_RANK + bank;
      period = same_bank ? ROW_PERIOD_SAME_BANK : ROW_PERIOD_ALL_BANK;
      rows   = ROWS / period;
      base   = rows * (bank_refreshes[index] % period);
      for (int unsigned i = 0; i < rows; i++) victim_clear(index, longint'(base) + longint'(i));
      bank_refreshes[index]++;
    endfunction

    // Command checks

    function int unsigned group_of(logic [BANK_W-1:0] bank);
      return int'(bank[BANK_W-1:BA_W]);
    endfunction

    function int unsigned set_of(logic [BANK_W-1:0] bank);
      return int'(bank[BA_W-1:0]);
    endfunction

    function bit covers(rec_t c, int unsigned bank);
      case (c.cmd)
        CMD_REFAB: return 1'b1;
        CMD_REFSB, CMD_RFM: return (bank % BANKS_PER_GROUP) == set_of(c.bank);
        default: return bank == int'(c.bank);
      endcase
    endfunction

    // Checks shared by explicit and auto-precharge. The column command that carries the
    // auto-precharge is already in last_rd or last_wr, and its own bound holds by construction.
    function void check_pre(rec_t p, string suffix);
      int unsigned r;
      int unsigned b;
      timing_t after_wr;
      r = 32'(p.rank);
      b = 32'(p.bank);
      after_wr = rules_of(last_wr[r][b]);
      need_gap({"tRAS", suffix}, p, last_act[r][b], int'(rules_of(last_act[r][b]).ras));
      need_gap({"tRTP", suffix}, p, last_rd[r][b], int'(rules_of(last_rd[r][b]).rtp));
      need_gap({"tWR", suffix}, p, last_wr[r][b],
               int'(after_wr.cwl) + BURST_NCK + int'(after_wr.wr));
    endfunction

    function void do_act(rec_t c);
      int unsigned r;
      int unsigned b;
      int unsigned g;
      int unsigned s;
      r = 32'(c.rank);
      b = 32'(c.bank);
      g = group_of(c.bank);
      s = set_of(c.bank);

      if (bank_open[r][b]) violation("ACT to open bank", c, last_act[r][b], "");
      need_gap("tRC", c, last_act[r][b], int'(rules_of(last_act[r][b]).rc));
      need_gap("tRP", c, last_pre[r][b], int'(rules_of(last_pre[r][b]).rp));
      for (int unsigned other = 0; other < BANK_GROUPS; other++) begin
        timing_t after_act;
        after_act = rules_of(group_act[r][other]);
        if (other == g) need_gap("tRRD_L", c, group_act[r][other], int'(after_act.rrd_l));
        else need_gap("tRRD_S", c, group_act[r][other], int'(after_act.rrd_s));
      end
      need_gap("tFAW", c, faw_ring[r][faw_ptr[r]], int'(rules_of(faw_ring[r][faw_ptr[r]]).faw));
      need_gap("tRFCsb", c, last_refsb[r][s], int'(rules_of(last_refsb[r][s]).rfcsb));
      need_gap("tRFM", c, last_rfm[r][s], int'(rules_of(last_rfm[r][s]).rfm));
      need_gap("tDRFM", c, last_drfm[r][b], int'(rules_of(last_drfm[r][b]).drfm));

      bank_open[r][b] = 1'b1;
      open_row[r][b] = c.row;
      last_act[r][b] = c;
      group_act[r][g] = c;
      faw_ring[r][faw_ptr[r]] = c;
      faw_ptr[r] = (faw_ptr[r] + 1) % FAW_DEPTH;
      hammer_act(r, b, 32'(c.row));
      exact_act(c);
      raa_act(c);
    endfunction

    function void do_column(rec_t c);
      int unsigned r;
      int unsigned b;
      int unsigned g;
      bit is_read;
      longint start;
      longint finish;
      line_key_t key;
      r = 32'(c.rank);
      b = 32'(c.bank);
      g = group_of(c.bank);
      is_read = (c.cmd == CMD_RD);

      if (!bank_open[r][b]) begin
        violation(is_read ? "RD to closed bank" : "WR to closed bank", c, last_pre[r][b], "");
      end
      need_gap("tRCD", c, last_act[r][b], int'(rules_of(last_act[r][b]).rcd));
      for (int unsigned other = 0; other < BANK_GROUPS; other++) begin
        timing_t after_rd;
        timing_t after_wr;
        after_rd = rules_of(group_rd[r][other]);
        after_wr = rules_of(group_wr[r][other]);
        if (is_read) begin
          if (other == g) begin
            need_gap("tCCD_L", c, group_rd[r][other], int'(after_rd.ccd_l));
            need_gap("tWTR_L", c, group_wr[r][other],
                     int'(after_wr.cwl) + BURST_NCK + int'(after_wr.wtr_l));
          end else begin
            need_gap("tCCD_S", c, group_rd[r][other], int'(after_rd.ccd_s));
            need_gap("tWTR_S", c, group_wr[r][other],
                     int'(after_wr.cwl) + BURST_NCK + int'(after_wr.wtr_s));
          end
        end else begin
          if (other == g) need_gap("tCCD_L", c, group_wr[r][other], int'(after_wr.ccd_l));
          else need_gap("tCCD_S", c, group_wr[r][other], int'(after_wr.ccd_s));
        end
      end
      if (!is_read) need_gap("tRTW", c, last_rd_any, int'(rules_of(last_rd_any).rtw));

      // Data bus
      start  = c.t + (is_read ? longint'(tim.cl) : longint'(tim.cwl));
      finish = start + longint'(BURST_NCK);
      for (int unsigned other = 0; other < RANKS; other++) begin
        longint turn;
        turn = (other == r) ? 0 : longint'(rules_of(burst_cmd[other]).rank_turn);
        if (burst_cmd[other].valid &&
            !(start >= burst_end[other] + turn || finish + turn <= burst_start[other])) begin
          violation((other == r) ? "data bus overlap" : "tRANK", c, burst_cmd[other], $sformatf(
                    ", bursts at nCK %0d and %0d", start, burst_start[other]));
        end
      end
      if (!burst_cmd[r].valid || start > burst_start[r]) begin
        burst_cmd[r]   = c;
        burst_start[r] = start;
        burst_end[r]   = finish;
      end
      cnt_bus_nck += BURST_NCK;

      if (is_read) begin
        last_rd[r][b] = c;
        group_rd[r][g] = c;
        last_rd_any = c;
      end else begin
        last_wr[r][b]  = c;
        group_wr[r][g] = c;
      end

      // Auto-precharge
      if (c.ap) begin
        rec_t   p;
        longint own;
        longint ras;
        own = c.t + (is_read ? longint'(tim.rtp) : longint'(tim.cwl) + longint'(BURST_NCK) + longint'(tim.wr));
        ras = last_act[r][b].valid ? last_act[r][b].t + longint'(rules_of(last_act[r][b]).ras) : own;
        p = c;
        p.implied = 1'b1;
        p.t = (own > ras) ? own : ras;
        check_pre(p, " (auto-precharge)");
        bank_open[r][b] = 1'b0;
        last_pre[r][b]  = p;
      end

      // Data
      key = line_key(r, b, 32'(open_row[r][b]), 32'(c.col));
      if (is_read) begin
        rd_entry_t e;
        e.due = c.cycle + longint'(rd_latency);
        e.snap_at = c.cycle + longint'(WRDATA_DELAY);
        if (e.snap_at > e.due - 1) e.snap_at = e.due - 1;
        e.key  = key;
        e.rank = c.rank;
        e.have = 1'b0;
        e.data = '0;
        rd_queue.push_back(e);
      end else begin
        wr_entry_t e;
        e.due = c.cycle + longint'(WRDATA_DELAY);
        e.key = key;
        e.wr  = c;
        wr_queue.push_back(e);
      end
    endfunction

    // A PRE to a closed bank does nothing, and tRP still counts from it. A pending auto-precharge
    // later than the PRE keeps its own time.
    function void do_pre(rec_t c);
      if (bank_open[c.rank][c.bank]) begin
        check_pre(c, "");
        bank_open[c.rank][c.bank] = 1'b0;
        last_pre[c.rank][c.bank]  = c;
      end else begin
        cnt_pre_closed++;
        if (!last_pre[c.rank][c.bank].valid || c.t > last_pre[c.rank][c.bank].t) begin
          last_pre[c.rank][c.bank] = c;
        end
      end
    endfunction

    function void do_refresh(rec_t c);
      int unsigned r;
      int unsigned s;
      r = 32'(c.rank);
      s = set_of(c.bank);

      for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
        if (covers(c, b)) begin
          if (bank_open[r][b]) begin
            violation($sformatf("%s with open bank", cmd_name(c.cmd)), c, last_act[r][b], "");
          end
          need_gap("tRP", c, last_pre[r][b], int'(rules_of(last_pre[r][b]).rp));
          need_gap("tDRFM", c, last_drfm[r][b], int'(rules_of(last_drfm[r][b]).drfm));
        end
      end

      if (c.cmd == CMD_REFAB || c.cmd == CMD_REFSB) exact_refresh(c);
      if (c.cmd != CMD_DRFM) raa_refresh(c);

      case (c.cmd)
        CMD_REFAB: begin
          need_gap("tRFCsb", c, last_refsb_any[r], int'(rules_of(last_refsb_any[r]).rfcsb));
          for (int unsigned set = 0; set < BANK_SETS; set++) begin
            need_gap("tRFM", c, last_rfm[r][set], int'(rules_of(last_rfm[r][set]).rfm));
          end
          last_refab[r] = c;
          paid_all[r]++;
          for (int unsigned set = 0; set < BANK_SETS; set++) paid_set[r][set]++;
          for (int unsigned b = 0; b < BANKS_PER_RANK; b++) hammer_periodic(r, b, 1'b0);
        end
        CMD_REFSB: begin
          need_gap("tRFCsb", c, last_refsb_any[r], int'(rules_of(last_refsb_any[r]).rfcsb));
          need_gap("tRFM", c, last_rfm[r][s], int'(rules_of(last_rfm[r][s]).rfm));
          if (s != refsb_next[r] && !refsb_any_set[r]) begin
            violation("REFsb order", c, last_refsb_any[r], $sformatf(
                      ", set %0d expected", refsb_next[r]));
          end
          refsb_next[r] = (s + 1) % BANK_SETS;
          refsb_any_set[r] = 1'b0;
          last_refsb[r][s] = c;
          last_refsb_any[r] = c;
          paid_set[r][s]++;
          for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
            hammer_periodic(r, g * BANKS_PER_GROUP + s, 1'b1);
          end
          if (reg_same_bank) exact_same_bank[r] = 1'b1;
        end
        CMD_RFM: begin
          need_gap("tRFCsb", c, last_refsb[r][s], int'(rules_of(last_refsb[r][s]).rfcsb));
          need_gap("tRFM", c, last_rfm[r][s], int'(rules_of(last_rfm[r][s]).rfm));
          last_rfm[r][s] = c;
        end
        default: begin
          need_gap("tRFCsb", c, last_refsb[r][s], int'(rules_of(last_refsb[r][s]).rfcsb));
          need_gap("tRFM", c, last_rfm[r][s], int'(rules_of(last_rfm[r][s]).rfm));
          last_drfm[r][c.bank] = c;
          victim_clear(r * BANKS_PER_RANK + 32'(c.bank), longint'(c.row) - 1);
          victim_clear(r * BANKS_PER_RANK + 32'(c.bank), longint'(c.row) + 1);
        end
      endcase
      if (c.cmd == CMD_REFAB || c.cmd == CMD_REFSB) exact_blocks(r, c.cycle);
    endfunction

    function void do_command(rec_t c);
      bit row_cmd;
      bit known;
      known   = 1'b1;
      row_cmd = 1'b0;
      case (c.cmd)
        CMD_ACT, CMD_PRE, CMD_REFAB, CMD_REFSB, CMD_RFM, CMD_DRFM: row_cmd = 1'b1;
        CMD_RD, CMD_WR: row_cmd = 1'b0;
        default: known = 1'b0;
      endcase

      // Slot and code
      if (!known) begin
        violation((c.cmd == CMD_NOP) ? "NOP with valid" : "unknown command code", c, last_bus, "");
        return;
      end
      if (c.slot == 1'b0 && !row_cmd) violation("column command in slot 0", c, last_bus, "");
      if (c.slot == 1'b1 && row_cmd) violation("row command in slot 1", c, last_bus, "");
      // A command at the edge where phy_init_done falls was issued while it was high
      if (!init_done && !init_seen) violation("command before phy_init_done", c, last_bus, "");

      // Command bus and all-bank refresh
      need_gap("command bus", c, last_bus, CMD_BUS_NCK);
      last_bus = c;
      need_gap("tRFC", c, last_refab[c.rank], int'(rules_of(last_refab[c.rank]).rfc));

      cnt_commands++;
      case (c.cmd)
        CMD_ACT: begin
          cnt_act++;
          do_act(c);
        end
        CMD_RD: begin
          cnt_rd++;
          do_column(c);
        end
        CMD_WR: begin
          cnt_wr++;
          do_column(c);
        end
        CMD_PRE: begin
          cnt_pre++;
          do_pre(c);
        end
        CMD_REFAB: begin
          cnt_refab++;
          do_refresh(c);
        end
        CMD_REFSB: begin
          cnt_refsb++;
          do_refresh(c);
        end
        CMD_RFM: begin
          cnt_rfm++;
          do_refresh(c);
        end
        default: begin
          cnt_drfm++;
          do_refresh(c);
        end
      endcase
    endfunction

    // Write data. The write-data stages hold no reset and start with unknown contents, so in the
    // first WRDATA_DELAY + 1 cycles of the power-on reset a valid may have no WR behind it. Only
    // those are let through. In any later reset the stages carry only WRs issued before it.

    function void check_write_data();
      bit due;
      bit power_on_stages;
      due = (wr_queue.size() != 0) && (wr_queue[0].due == cycle);
      power_on_stages = in_reset && (cycle <= longint'(WRDATA_DELAY));
      if (wr_valid && due) begin
        store_line(wr_queue[0].key, wr_data);
        void'(wr_queue.pop_front());
      end else if (wr_valid && !power_on_stages) begin
        flag("write data stray", $sformatf(
             "phy_wr_valid with no WR %0d cycles earlier", WRDATA_DELAY));
      end else if (due) begin
        flag("write data missing", $sformatf("no phy_wr_valid for %s", describe(wr_queue[0].wr)));
        void'(wr_queue.pop_front());
      end
    endfunction

    // Refresh bound. Ticks fall at nCK t0 + k * tREFI from the rise of phy_init_done, and the
    // commands of a tick's own cycle are counted before it. A tick whose nCK is not a cycle
    // boundary falls due in the next cycle, the first one that starts at or after it, as the
    // ceil(tREFI / 4) of a set of REF_ENABLE has it, and the intervals keep their exact length in
    // nCK. A fall of phy_init_done is taken as a new initialization, so the count starts again at
    // the next rise.
    function void start_refresh();
      if (ref_enable && !ref_started && init_done) begin
        ref_started = 1'b1;
        ref_ticks = 0;
        ref_last_tick = cycle * NCK_PER_CYCLE;
        ref_interval = (tim.refi == 0) ? 1 : longint'(tim.refi);
        ref_next_tick = ref_last_tick + ref_interval;
        for (int r = 0; r < RANKS; r++) begin
          paid_all[r] = 0;
          refresh_extra[r] = 0;
          for (int s = 0; s < BANK_SETS; s++) paid_set[r][s] = 0;
        end
      end
    endfunction

    // A REFab pays one refresh in either mode and counts for every set, so the smallest count of
    // the sets is what the rank has paid in both modes.
    function longint owed_refreshes(int unsigned r);
      int unsigned paid;
      paid = paid_set[r][0];
      for (int s = 1; s < BANK_SETS; s++) if (paid_set[r][s] < paid) paid = paid_set[r][s];
      return longint'(ref_ticks) - longint'(paid);
    endfunction

    function void check_refresh();
      if (!ref_enable || !ref_started) return;
      while (ref_next_tick <= cycle * NCK_PER_CYCLE) begin
        ref_ticks++;
        if (in_reset || ref_next_tick <= recovery_end) window_ticks++;
        for (int r = 0; r < RANKS; r++) begin
          longint owed;
          longint bound;
          owed  = owed_refreshes(r);
          bound = longint'(ref_postpone) + 1 + longint'(refresh_extra[r]);
          if (!in_reset && !in_grace && owed > bound) begin
            flag("refresh bound", $sformatf(
                 "rank %0d owes %0d refreshes at tick %0d (nCK %0d), bound POSTPONE + 1 = %0d%s",
                 r,
                 owed,
                 ref_ticks,
                 ref_next_tick,
                 ref_postpone + 1,
                 (refresh_extra[r] != 0) ? $sformatf(" plus %0d from resets", refresh_extra[r]) : ""
                 ));
          end
        end
        ref_last_tick = ref_next_tick;
        ref_next_tick += ref_interval;
      end
    endfunction

    // The model cannot see the cycle in which a new tREFI takes over, so the next tick takes the
    // longer of the two intervals from the last one.
    function void retime_refresh(longint prior_refi, longint after);
      longint interval;
      ref_interval = (after == 0) ? 1 : after;
      if (!ref_started || prior_refi == after) return;
      interval = (prior_refi > after) ? prior_refi : after;
      ref_next_tick = ref_last_tick + ((interval == 0) ? 1 : interval);
    endfunction

    // After a reset the controller takes its owed count to be 16, whatever the rank really owed.
    // The bound after it is POSTPONE + 1 plus the ticks that fell in the reset and its recovery
    // wait, and plus whatever the rank owed beyond 16 when the reset began, which only earlier
    // resets can have left. Ticks in the reset and the grace window after it are not checked.
    // The specification does not say whether the REFsb order runs on across a reset, so the first
    // REFsb after one may go to any set.
    function void reset_began();
      for (int r = 0; r < RANKS; r++) reset_owed[r] = ref_started ? owed_refreshes(r) : 0;
      window_ticks = 0;
      recovery_end = -1;
      exact_reset_began();
    endfunction

    function void reset_ended();
      foreach (refsb_any_set[r]) refsb_any_set[r] = 1'b1;
      in_reset = 1'b0;
      in_grace = ref_started;
      recovery_end = cycle * NCK_PER_CYCLE + RECOVERY_NCK;
      grace_end = recovery_end + longint'(tim.rfc) + RECOVERY_MARGIN_NCK;
      exact_reset_ended();
    endfunction

    function void grace_ended();
      in_grace = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        longint beyond;
        beyond = reset_owed[r] - longint'(RESET_OWED_START);
        refresh_extra[r] = window_ticks + ((beyond > 0) ? int'(beyond) : 0);
      end
    endfunction

    // Exact refresh checks

    function void register_written(longint at, logic [11:0] offset, logic [31:0] data,
                                   logic [3:0] strb);
      reg_event_t e;
      e.cycle = at;
      e.offset = offset;
      e.data = data;
      e.strb = strb;
      reg_events.push_back(e);
    endfunction

    function longint exact_owed(int unsigned r);
      int unsigned paid;
      paid = exact_paid[r][0];
      for (int s = 1; s < BANK_SETS; s++) if (exact_paid[r][s] < paid) paid = exact_paid[r][s];
      return exact_base[r] + exact_ticks - longint'(paid);
    endfunction

    // A restart of the timer in cycle start, with the owed count it starts from
    function void exact_restart(longint start, longint owed_start);
      exact_on = exact_enabled;
      exact_held = !reg_ref_enable;
      exact_hold_from = start;
      exact_known = 1'b1;
      exact_refi_next = 0;
      exact_next_nck = start * NCK_PER_CYCLE + ((exact_refi == 0) ? 1 : exact_refi);
      exact_ticks = 0;
      for (int r = 0; r < RANKS; r++) begin
        exact_base[r] = owed_start;
        exact_run_start[r] = cycle;
        exact_armed[r] = (owed_start <= longint'(reg_postpone));
        for (int s = 0; s < BANK_SETS; s++) exact_paid[r][s] = 0;
      end
      exact_all_blocks(cycle);
    endfunction

    function void exact_stop();
      exact_on = 1'b0;
      exact_held = 1'b0;
      exact_ticks = 0;
      for (int r = 0; r < RANKS; r++) begin
        exact_base[r] = 0;
        exact_same_bank[r] = 1'b0;
        for (int s = 0; s < BANK_SETS; s++) exact_paid[r][s] = 0;
      end
      exact_all_blocks(cycle);
    endfunction

    // Reset values of the registers the checks read
    function void exact_reset_began();
      reg_ref_enable = 1'b1;
      reg_same_bank = 1'b0;
      reg_postpone = POSTPONE_RESET;
      reg_events.delete();
      reset_with_init = init_done;
      exact_refi = longint'(TIMING_DEFAULT.refi);
      exact_stop();
      reg_rfm_enable = 1'b1;
      reg_raaimt = RAAIMT_RESET;
      reg_raammt = RAAMMT_RESET;
      for (int r = 0; r < RANKS; r++) begin
        raa_known[r] = 1'b1;
        for (int b = 0; b < BANKS_PER_RANK; b++) raa[r][b] = init_done ? RAA_MAX : 0;
      end
    endfunction

    function void exact_reset_ended();
      if (reset_with_init && init_done)
        exact_restart(cycle, longint'(RESET_OWED_START));
    endfunction

    function void exact_init_rose();
      if (!in_reset) exact_restart(cycle, 0);
    endfunction

    // Register writes take effect in the cycle after their access phase
    function void exact_apply_writes();
      while (reg_events.size() != 0 && reg_events[0].cycle < cycle) begin
        reg_event_t e;
        e = reg_events.pop_front();
        if (e.offset == REG_CTRL_OFFSET && e.strb[0]) begin
          bit enable;
          bit same_bank;
          enable = e.data[0];
          same_bank = e.data[1];
          if (reg_ref_enable && !enable) begin
            ref_clear_cycle = e.cycle;
            reg_ref_enable = 1'b0;
            exact_held = 1'b1;
            exact_hold_from = e.cycle;
          end else if (!reg_ref_enable && enable) begin
            reg_ref_enable = 1'b1;
            if (exact_held) exact_next_nck += (e.cycle - exact_hold_from) * longint'(NCK_PER_CYCLE);
            exact_held = 1'b0;
          end
          if (reg_same_bank != same_bank)
            for (int r = 0; r < RANKS; r++) exact_same_bank[r] = 1'b0;
          reg_same_bank = same_bank;
          if (reg_rfm_enable != e.data[2]) raa_write_cycle = e.cycle;
          reg_rfm_enable = e.data[2];
        end
        if (e.offset == REG_RAA_CFG_OFFSET && e.data[7:0] != 0) begin
          logic [31:0] value;
          value = {reg_raammt[15:0], reg_raaimt[15:0]};
          if (e.strb[0]) value[7:0] = e.data[7:0];
          if (e.strb[2]) value[23:16] = e.data[23:16];
          if (e.strb[3]) value[31:24] = e.data[31:24];
          if (32'(value[7:0]) != reg_raaimt) raaimt_write_cycle = e.cycle;
          reg_raaimt = 32'(value[7:0]);
          reg_raammt = 32'(value[25:16]);
          raa_write_cycle = e.cycle;
        end
        if (e.offset == REG_REF_CFG_OFFSET && e.strb[0]) begin
          reg_postpone = 32'(e.data[3:0]);
          for (int r = 0; r < RANKS; r++)
            if (exact_owed(r) > longint'(reg_postpone)) exact_armed[r] = 1'b0;
        end
        exact_all_blocks((e.offset == REG_REF_CFG_OFFSET) ? e.cycle + 1 : e.cycle);
      end
    endfunction

    // A due cycle adds one to the owed count from the next cycle. The commands of the due cycle
    // are counted before it, so the bound is judged here, once in each cycle that can raise it.
    function void exact_tick();
      if (!exact_enabled || !exact_on || exact_held) return;
      while (exact_next_nck <= cycle * NCK_PER_CYCLE) begin
        for (int r = 0; r < RANKS; r++) if (exact_owed(r) <= 0) exact_run_start[r] = cycle;
        exact_ticks++;
        exact_last_due = cycle;
        for (int r = 0; r < RANKS; r++) begin
          longint owed;
          owed = exact_owed(r);
          if (exact_known && exact_armed[r] && owed > longint'(reg_postpone) + 1) begin
            flag("refresh bound, owed count", $sformatf(
                 "rank %0d owes %0d refreshes from cycle %0d, POSTPONE + 1 = %0d",
                 r, owed, cycle + 1, reg_postpone + 1));
          end
        end
        exact_all_blocks(cycle);
        if (exact_refi_next != 0) begin
          exact_refi = exact_refi_next;
          exact_refi_next = 0;
        end
        exact_next_nck += (exact_refi == 0) ? 1 : exact_refi;
      end
    endfunction

    // A swap somewhere in cycles lo to hi. The interval running at the swap keeps its length and
    // the next one takes the new tREFI, unless a due cycle fell in the window.
    function void exact_swap(longint lo, longint hi, longint after);
      if (after == exact_refi && exact_refi_next == 0) return;
      if (exact_on && exact_last_due >= lo && exact_last_due <= hi) begin
        exact_known = 1'b0;
        exact_all_blocks(cycle);
      end
      if (exact_on) exact_refi_next = after;
      else exact_refi = after;
    endfunction

    // A REFab or REFsb pays only while a refresh is owed, also in the refresh drain while
    // REF_ENABLE holds 0
    function void exact_refresh(rec_t c);
      int unsigned r;
      if (!exact_enabled) return;
      r = 32'(c.rank);
      if (!exact_on) return;
      if (exact_known && exact_owed(r) <= 0)
        violation("refresh with none owed", c, last_refab[r], (!reg_ref_enable) ? $sformatf(
                  ", REF_ENABLE cleared by the write ending in cycle %0d", ref_clear_cycle) : "");
      if (c.cmd == CMD_REFAB) begin
        for (int s = 0; s < BANK_SETS; s++) exact_paid[r][s]++;
      end else begin
        exact_paid[r][set_of(c.bank)]++;
      end
      if (exact_owed(r) <= longint'(reg_postpone)) exact_armed[r] = 1'b1;
    endfunction

    // RAAMMT block. The ACT that brings a bank to RAAMMT blocks the next one, so no ACT goes to a
    // bank whose count is at or above RAAMMT while RFM_ENABLE is set.
    function void raa_act(rec_t c);
      int unsigned r;
      int unsigned b;
      if (!exact_enabled) return;
      r = 32'(c.rank);
      b = 32'(c.bank);
      if (raa_known[r] && reg_rfm_enable && !in_reset && raa[r][b] >= reg_raammt &&
          c.cycle > raa_write_cycle + RAA_WRITE_SETTLE) begin
        violation("ACT at RAAMMT", c, last_act[r][b], $sformatf(
                  ", RAA count %0d, RAAMMT %0d", raa[r][b], reg_raammt));
      end
      if (raa[r][b] < RAA_MAX) raa[r][b]++;
    endfunction

    function void raa_refresh(rec_t c);
      int unsigned r;
      r = 32'(c.rank);
      if (c.cycle <= raaimt_write_cycle + 2) raa_known[r] = 1'b0;
      for (int unsigned b = 0; b < BANKS_PER_RANK; b++) begin
        if (covers(c, b)) raa[r][b] = (raa[r][b] > reg_raaimt) ? raa[r][b] - reg_raaimt : 0;
      end
    endfunction

    // Refresh blocks of the ACT block table. A set is blocked from the cycle of the cause, and an
    // ACT chosen before it can reach the PHY up to two cycles later. With REF_SAME_BANK at 0 the
    // whole rank is blocked while it owes a refresh, in all-bank mode and in the early close of
    // a rank still in same-bank mode. With REF_SAME_BANK at 1 a rank counts as in same-bank mode
    // from its first REFsb after the write, and until then it is not judged. The refresh drain
    // blocks the whole rank in either mode while REF_ENABLE holds 0 and a refresh is owed, from
    // the last cycle of the clear's access phase.
    function void exact_blocks(int unsigned r, longint at);
      bit want[BANK_SETS];
      longint owed;
      owed = exact_owed(r);
      for (int s = 0; s < BANK_SETS; s++) want[s] = 1'b0;
      if (exact_on && exact_known && !in_reset) begin
        if (!reg_same_bank || !reg_ref_enable) begin
          if (owed >= 1) for (int s = 0; s < BANK_SETS; s++) want[s] = 1'b1;
        end else if (exact_same_bank[r]) begin
          if (owed >= 2 || (owed >= 1 && reg_postpone == 0))
            for (int s = 0; s < BANK_SETS; s++) want[s] = 1'b1;
          else if (owed == 1) want[refsb_next[r]] = 1'b1;
        end
      end
      for (int s = 0; s < BANK_SETS; s++) begin
        if (want[s] && !blocked[r][s]) blocked_since[r][s] = at;
        blocked[r][s] = want[s];
      end
    endfunction

    function void exact_all_blocks(longint at);
      for (int r = 0; r < RANKS; r++) exact_blocks(r, at);
    endfunction

    function void exact_act(rec_t c);
      int unsigned r;
      int unsigned s;
      if (!exact_enabled) return;
      r = 32'(c.rank);
      s = set_of(c.bank);
      if (!exact_on || !exact_known || in_reset || !blocked[r][s]) return;
      if (c.cycle > blocked_since[r][s] + 2) begin
        violation("ACT with refresh pending", c, last_refab[r], $sformatf(
                  ", set %0d blocked from cycle %0d (rank owes %0d, REF_SAME_BANK %0d), last ACT let through in cycle %0d",
                  s, blocked_since[r][s], exact_owed(r), reg_same_bank, blocked_since[r][s] + 2));
      end
    endfunction

    // Read return

    function void snapshot_reads();
      foreach (rd_queue[i]) begin
        if (!rd_queue[i].have && rd_queue[i].snap_at <= cycle) begin
          rd_queue[i].data = read_line(rd_queue[i].key, 32'(rd_queue[i].rank));
          rd_queue[i].have = 1'b1;
        end
      end
    endfunction

    function stats_t stats();
      stats_t s;
      s.violations = violations;
      s.commands = cnt_commands;
      s.act = cnt_act;
      s.rd = cnt_rd;
      s.wr = cnt_wr;
      s.pre = cnt_pre;
      s.refab = cnt_refab;
      s.refsb = cnt_refsb;
      s.rfm = cnt_rfm;
      s.drfm = cnt_drfm;
      s.bus_nck = cnt_bus_nck;
      s.max_victim = max_victim_count;
      s.over_limit = victims_over_limit;
      s.pre_closed = cnt_pre_closed;
      s.resets = cnt_resets;
      return s;
    endfunction

    function int unsigned rule_count(string rule);
      return violation_count.exists(rule) ? violation_count[rule] : 0;
    endfunction

    function int unsigned victim_count(int unsigned rank, int unsigned bank, int unsigned row);
      int unsigned index;
      index = rank * BANKS_PER_RANK + bank;
      return victim[index].exists(row) ? victim[index][row].count : 0;
    endfunction

    function dev_word_t device_word(line_key_t key, int unsigned dev);
      return mem[dev].exists(key) ? mem[dev][key] : '0;
    endfunction

    // Cycle

    function rec_t slot_rec(slot_t pins, bit slot);
      rec_t c;
      c.valid   = 1'b1;
      c.implied = 1'b0;
      c.slot    = slot;
      c.cmd     = cmd_e'(pins.cmd);
      c.rank    = pins.rank;
      c.bank    = pins.bank;
      c.row     = pins.row;
      c.col     = pins.col;
      c.ap      = pins.ap;
      c.phase   = pins.phase;
      c.cycle   = cycle;
      c.t       = cycle * NCK_PER_CYCLE + longint'(c.phase);
      return c;
    endfunction

    function void clock(logic reset_n, logic init, slot_t slot0, slot_t slot1, logic write_valid,
                        line_t write_data, output logic read_valid, output line_t read_data);
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? LFSR_TAPS : 32'h0);
      init_done  = (init === 1'b1);
      wr_valid   = (write_valid === 1'b1);
      wr_data    = write_data;
      read_valid = 1'b0;
      read_data  = {(PHY_DATA_W / 32) {lfsr}};

      if ($isunknown({reset_n, init, slot0.valid, slot1.valid})
          || (reset_n === 1'b1 && $isunknown(write_valid))) begin
        flag("unknown control input", $sformatf(
             "rst_n %b phy_init_done %b phy_cmd0_valid %b phy_cmd1_valid %b phy_wr_valid %b",
             reset_n,
             init,
             slot0.valid,
             slot1.valid,
             write_valid
             ));
      end

      // Reset watch. The first edge that samples rst_n low still sees the outputs registered
      // before it, so valids there are the controller's last commands and are not flagged. Write
      // data of WRs issued before the reset is expected throughout.
      if (reset_n !== 1'b1) begin
        if (!in_reset) begin
          in_reset = 1'b1;
          in_grace = 1'b0;
          cnt_resets++;
          reset_began();
        end
        if (reset_seen && (slot0.valid === 1'b1 || slot1.valid === 1'b1)) begin
          flag("valid during reset", $sformatf(
               "phy_cmd0_valid %b phy_cmd1_valid %b", slot0.valid, slot1.valid));
        end
        reset_seen = 1'b1;
      end else begin
        if (in_reset) reset_ended();
        reset_seen = 1'b0;
      end
      if (in_grace && cycle * NCK_PER_CYCLE >= grace_end) grace_ended();

      if (init_seen && !init_done) ref_started = 1'b0;
      if (!init_seen && init_done) begin
        dram_initialized();
        exact_init_rose();
      end
      start_refresh();
      exact_apply_writes();

      begin
        rec_t first;
        rec_t second;
        bit   have_first;
        bit   have_second;

        // Commands in DRAM clock order
        have_first  = (slot0.valid === 1'b1);
        have_second = (slot1.valid === 1'b1);
        first       = slot_rec(slot0, 1'b0);
        second      = slot_rec(slot1, 1'b1);
        if (have_first && have_second && second.phase < first.phase) begin
          do_command(second);
          do_command(first);
        end else begin
          if (have_first) do_command(first);
          if (have_second) do_command(second);
        end

        init_seen = init_done;
        check_write_data();
        snapshot_reads();
        check_refresh();
        exact_tick();

        // Return that falls due in the next cycle
        while (rd_queue.size() != 0 && rd_queue[0].due <= cycle) begin
          $display("%%Warning: DRAM model cycle %0d: read due in cycle %0d was never returned",
                   cycle, rd_queue[0].due);
          void'(rd_queue.pop_front());
        end
        if (rd_queue.size() != 0 && rd_queue[0].due == cycle + 1) begin
          rd_entry_t e;
          e = rd_queue.pop_front();
          if (!e.have) e.data = read_line(e.key, 32'(e.rank));
          if (drop_pending) begin
            drop_pending = 1'b0;
          end else begin
            read_valid = 1'b1;
            read_data  = e.data;
          end
        end else if (stray_pending) begin
          stray_pending = 1'b0;
          read_valid = 1'b1;
          read_data = junk_line();
        end
      end

      cycle++;
    endfunction
  endclass

  // Every method of the channel is a real function in the simulator, because Verilator would
  // otherwise inline each check at every call site and the model would take minutes to compile.
  // Counters are copied out through stats(), since direct reads of class members right after a
  // method call were seen to return stale values.
  oxl_dram_channel channel = new();

  int unsigned violations = 0;
  int unsigned cnt_commands = 0;
  int unsigned cnt_act = 0;
  int unsigned cnt_rd = 0;
  int unsigned cnt_wr = 0;
  int unsigned cnt_pre = 0;
  int unsigned cnt_refab = 0;
  int unsigned cnt_refsb = 0;
  int unsigned cnt_rfm = 0;
  int unsigned cnt_drfm = 0;
  int unsigned cnt_bus_nck = 0;
  int unsigned max_victim_count = 0;
  int unsigned victims_over_limit = 0;
  int unsigned cnt_pre_closed = 0;
  int unsigned cnt_resets = 0;

  function automatic void sync();
    stats_t s;
    s = channel.stats();
    violations = s.violations;
    cnt_commands = s.commands;
    cnt_act = s.act;
    cnt_rd = s.rd;
    cnt_wr = s.wr;
    cnt_pre = s.pre;
    cnt_refab = s.refab;
    cnt_refsb = s.refsb;
    cnt_rfm = s.rfm;
    cnt_drfm = s.drfm;
    cnt_bus_nck = s.bus_nck;
    max_victim_count = s.max_victim;
    victims_over_limit = s.over_limit;
    cnt_pre_closed = s.pre_closed;
    cnt_resets = s.resets;
  endfunction

  // Testbench API

  function automatic void set_timing(timing_t t);
    channel.set_timing(t);
  endfunction

  function automatic void begin_timing_change(timing_t t);
    channel.begin_timing_change(t);
  endfunction

  function automatic void end_timing_change(longint swap_after = -1);
    channel.end_timing_change(swap_after);
  endfunction

  function automatic void set_rd_latency(int unsigned cycles);
    channel.set_rd_latency(cycles);
  endfunction

  function automatic int unsigned rd_latency();
    return channel.rd_latency;
  endfunction

  function automatic void set_refresh(bit enable, bit same_bank, int unsigned postpone);
    channel.set_refresh(enable, same_bank, postpone);
  endfunction

  function automatic void set_victim_limit(int unsigned n);
    channel.set_victim_limit(n);
  endfunction

  function automatic void set_exact_checks(bit on);
    channel.set_exact_checks(on);
  endfunction

  function automatic void register_written(longint at, logic [11:0] offset, logic [31:0] data,
                                           logic [3:0] strb);
    channel.register_written(at, offset, data, strb);
  endfunction

  function automatic int unsigned victim_limit();
    return channel.victim_limit;
  endfunction

  function automatic void power_on();
    channel.power_on();
  endfunction

  function automatic int unsigned bank_refreshes(int unsigned rank, int unsigned bank);
    return channel.bank_refreshes[rank*BANKS_PER_RANK+bank];
  endfunction

  function automatic int unsigned refresh_extra(int unsigned rank);
    return channel.refresh_extra[rank];
  endfunction

  function automatic longint owed_refreshes(int unsigned rank);
    return channel.owed_refreshes(rank);
  endfunction

  function automatic void set_dead_device(int unsigned rank, int unsigned dev, bit is_dead);
    channel.set_dead_device(rank, dev, is_dead);
  endfunction

  function automatic void inject_stray_valid();
    channel.inject_stray_valid();
  endfunction

  function automatic void drop_next_return();
    channel.drop_next_return();
  endfunction

  function automatic void poke(int unsigned rank, int unsigned bank, int unsigned row,
                               int unsigned col, line_t raw);
    channel.poke(rank, bank, row, col, raw);
  endfunction

  function automatic line_t peek(int unsigned rank, int unsigned bank, int unsigned row,
                                 int unsigned col);
    return channel.peek(rank, bank, row, col);
  endfunction

  function automatic void corrupt_symbols(int unsigned rank, int unsigned bank, int unsigned row,
                                          int unsigned col, line_t xor_mask);
    channel.corrupt_symbols(rank, bank, row, col, xor_mask);
  endfunction

  function automatic logic [DEV_WORD_W-1:0] peek_device(
      int unsigned rank, int unsigned bank, int unsigned row, int unsigned col, int unsigned dev);
    return channel.device_word(channel.line_key(rank, bank, row, col), dev);
  endfunction

  function automatic int unsigned rule_count(string rule);
    return channel.rule_count(rule);
  endfunction

  function automatic string last_violation();
    return channel.last_violation;
  endfunction

  function automatic int unsigned victim_count(int unsigned rank, int unsigned bank,
                                               int unsigned row);
    return channel.victim_count(rank, bank, row);
  endfunction

  function automatic void final_report();
    channel.final_report();
  endfunction

  // Channel

  initial begin
    phy_rd_valid = 1'b0;
    phy_rd_data  = '0;
  end

  always @(posedge clk) begin
    logic  read_valid;
    line_t read_data;
    channel.clock(rst_n, phy_init_done, {
                  phy_cmd0_valid,
                  phy_cmd0_cmd,
                  phy_cmd0_rank,
                  phy_cmd0_bank,
                  phy_cmd0_row,
                  phy_cmd0_col,
                  phy_cmd0_ap,
                  phy_cmd0_phase
                  }, {
                  phy_cmd1_valid,
                  phy_cmd1_cmd,
                  phy_cmd1_rank,
                  phy_cmd1_bank,
                  phy_cmd1_row,
                  phy_cmd1_col,
                  phy_cmd1_ap,
                  phy_cmd1_phase
                  }, phy_wr_valid, phy_wr_data, read_valid, read_data);
    phy_rd_valid <= read_valid;
    phy_rd_data  <= read_data;
    sync();
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
