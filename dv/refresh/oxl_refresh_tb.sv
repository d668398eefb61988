// Refresh and hammer management unit testbench, driven through the ports of oxl_refresh only

// The bench is behavioral. Its reference state is updated with blocking assignments in one
// process, and its helpers take 32-bit integers of which they use the low bits.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module oxl_refresh_tb;
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned SETS = BANKS_PER_GROUP;
  localparam int unsigned PERIOD_ALL_BANK = 8192;
  localparam int unsigned PERIOD_SAME_BANK = 16384;
  localparam int unsigned POSTPONE_RESET = 4;
  localparam int unsigned OWED_RESET = 16;
  localparam int unsigned OWED_STATUS_MAX = 15;
  localparam int unsigned TICK_SLACK = 3;
  localparam int unsigned SETTLE = 2;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned SPACING = 8;
  localparam int unsigned ACT_HOLD = 4;
  localparam int unsigned RAA_MAX = 1023;
  localparam logic [31:0] SEED_A_RESET = 32'h6A09_E667;
  localparam logic [31:0] SEED_B_RESET = 32'hBB67_AE85;

  // Sampler feedback, from Table A-1 of the pseudorandom code generation thesis (Appendix A):
  // the powers below x^32 of octal 40020000007 and 40460216667
  localparam logic [31:0] TAPS_A = 32'h0040_0007;
  localparam logic [31:0] TAPS_B = 32'h04C1_1DB7;
  localparam int unsigned LFSR_STEPS_PER_CYCLE = 16;

  // Request classes, highest priority first
  typedef enum int unsigned {
    CLASS_URGENT_REF = 0,
    CLASS_URGENT_RFM = 1,
    CLASS_DRFM       = 2,
    CLASS_RFM        = 3,
    CLASS_REF        = 4,
    CLASS_NONE       = 5
  } class_e;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   phy_init_done = 1'b1;
  longint now = 0;
  longint reset_end = 0;
  string  test_name;
  int unsigned seed;
  longint watchdog_limit = 2_000_000;

  always #5 clk = ~clk;

  oxl_maint_if maint_bus ();
  oxl_issue_if issue_bus ();
  oxl_cfg_if cfg_bus ();

  oxl_refresh u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .maint        (maint_bus),
      .issue        (issue_bus),
      .cfg          (cfg_bus)
  );

  typedef struct {
    int unsigned rank;
    int unsigned bank;
    int unsigned rows[$];
    bit          straddle;
    bit          tight;
    int unsigned filler_pct;
    int unsigned budget[$];
    int unsigned window_id;
    int unsigned next;
  } pattern_t;

  // Cycle watchdog
  always @(posedge clk) begin
    if (now > watchdog_limit) begin
      $display("FAIL %s: cycle watchdog at %0d cycles", test_name, now);
      $finish;
    end
  end

  // Configuration
  cfg_t cfg;
  timing_t tim;
  cfg_pulse_t pulse;
  bit commit_req = 1'b0;

  function automatic void default_config();
    cfg = '0;
    cfg.rob_cap = 7'd16;
    cfg.rd_latency = 6'd16;
    cfg.ref_enable = 1'b1;
    cfg.ref_same_bank = 1'b0;
    cfg.ref_postpone = 4'(POSTPONE_RESET);
    cfg.rfm_enable = 1'b0;
    cfg.raaimt = 8'd64;
    cfg.raammt = 10'd192;
    cfg.drfm_enable = 1'b1;
    cfg.frt_window_log2 = 4'd6;
    cfg.post_level = 20'd504;
    cfg.sampler_enable = 1'b0;
    cfg.sampler_prob = 16'd64;
    cfg.seed_a = SEED_A_RESET;
    cfg.seed_b = SEED_B_RESET;
    tim = TIMING_DEFAULT;
    pulse = '0;
  endfunction

  // Older register layouts keep a count threshold and a window in refreshes next to the
  // post level, so they are driven with the same figures.
  always_comb begin
    cfg_bus.cfg = cfg;
    cfg_bus.tim = tim;
    cfg_bus.pulse = pulse;
    cfg_bus.commit_req = commit_req;
  end

  // Reference state and the bench scheduler, all from the specification. They live in a class
  // so that Verilator compiles each method once instead of copying it into every caller.
  class bench_c;
    string name = "";
    int unsigned errors = 0;
    longint now = 0;
    longint reset_end = 0;
    logic [31:0] rng = 32'h1;
    cfg_t cfg;
    timing_t tim;
    maint_t req[RANKS];
    logic [BANKS-1:0] act_block;
    refresh_status_t st;

    function automatic void fail(string why);
      errors++;
      if (errors <= 12) $display("ERROR %s cycle %0d: %s", name, now, why);
    endfunction


    // Random numbers on the fixed seed

    function automatic int unsigned rand_below(int unsigned limit);
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 17);
      rng = rng ^ (rng << 5);
      return (limit == 0) ? 0 : rng % limit;
    endfunction

    // Refresh mode each rank has taken. A rank takes a new REF_SAME_BANK only between refreshes,
    // so the bench holds ACTs to a rank from the change until the rank shows its first refresh
    // in the new mode.
    bit rank_same_bank[RANKS];

    function automatic bit mode_settled(int unsigned r);
      return rank_same_bank[r] == cfg.ref_same_bank;
    endfunction

    function automatic int unsigned period_of_mode(bit same_bank);
      return same_bank ? PERIOD_SAME_BANK : PERIOD_ALL_BANK;
    endfunction

    function automatic logic [3:0] effective_log2(bit same_bank);
      logic [3:0] log2_period = same_bank ? 4'd14 : 4'd13;
      return (cfg.frt_window_log2 > log2_period) ? log2_period : cfg.frt_window_log2;
    endfunction

    function automatic int unsigned window_of_mode(bit same_bank);
      return 1 << effective_log2(same_bank);
    endfunction

    function automatic int unsigned period(int unsigned r = 0);
      return period_of_mode(rank_same_bank[r]);
    endfunction

    function automatic int unsigned window(int unsigned r = 0);
      return window_of_mode(rank_same_bank[r]);
    endfunction

    function automatic int unsigned limit_of_postpone();
      return int'(cfg.ref_postpone) + 1;
    endfunction

    // Reference state, all from the specification

    // Refresh count of every bank since reset, for the table windows, and since the start of the
    // run, for the victim accounting. The run starts with the reset.
    int unsigned bank_refreshes[BANKS];
    int unsigned window_refreshes[BANKS];
    int unsigned refsb_count[RANKS][SETS];
    int unsigned refab_count[RANKS];
    int unsigned refsb_next[RANKS];

    // Frequent-row table and DRFM pending register per bank
    bit          entry_valid[BANKS][ENTRIES];
    int unsigned entry_row[BANKS][ENTRIES];
    int unsigned entry_count[BANKS][ENTRIES];
    int unsigned spill[BANKS];
    bit          pending[BANKS];
    int unsigned pending_row[BANKS];
    longint      pending_since[BANKS];
    int unsigned posts = 0;
    int unsigned table_posts = 0;
    int unsigned sampler_posts = 0;
    int unsigned sat_strict = 0;
    int unsigned sat_loose = 0;
    int unsigned drfm_issued = 0;

    // RAA counters
    int unsigned raa[BANKS];

    // Victim accounting
    int unsigned victim[BANKS][int unsigned];
    int unsigned victim_limit = 0;
    int unsigned max_victim = 0;
    int unsigned max_victim_bank = 0;
    int unsigned max_victim_row = 0;
    int unsigned over_limit = 0;

    // Sampler prediction: every ACT with the cycle of its broadcast and whether it posted
    longint      act_cycle[$];
    bit          act_sampled[$];
    int unsigned act_row_of[$];
    int unsigned act_bank_of[$];
    longint      seed_load_cycle[2][$];
    logic [31:0] seed_load_value[2][$];

    // Issue bookkeeping
    longint      last_act[BANKS];
    int unsigned acts = 0;
    int unsigned maint_issued[RANKS];
    longint      settle_until[RANKS];
    bit          shown[RANKS];
    maint_t      shown_req[RANKS];
    longint      issue_at[RANKS];
    logic [CLASS_NONE-1:0] eligible_history[RANKS][HISTORY];
    logic [BANKS_PER_RANK-1:0] pending_history[RANKS][HISTORY];
    int unsigned rfm_history[RANKS][HISTORY];
    int unsigned max_owed_seen[RANKS];
    bit          recovered[RANKS];
    bit          recovering[RANKS];
    int unsigned limit_seen[RANKS];
    bit          batch[RANKS];
    int unsigned owed_mismatches = 0;
    int unsigned owed_start = OWED_RESET;
    // Cycles since reset in which REF_ENABLE was clear, when the timer stands still
    longint disabled_cycles = 0;

    // Hammer guard per rank, with the refreshes of each bank set since it started. The unit
    // ends the guard one cycle after the refresh that completes it, so an ACT in that cycle is
    // still guarded.
    bit          dram_ready = 1'b1;
    bit          acted[RANKS];
    bit          guard_on[RANKS];
    int unsigned guard_refreshes[RANKS][SETS];
    longint      guard_lag_until[RANKS];
    longint      guard_check_from[RANKS];
    int unsigned guard_starts = 0;
    int unsigned guard_ends = 0;
    int unsigned guard_posts = 0;
    logic [3:0]  window_log2_seen[RANKS];

    function automatic int unsigned bank_index(int unsigned rank, int unsigned bank);
      return rank * BANKS_PER_RANK + bank;
    endfunction

    function automatic int unsigned set_of(int unsigned bank);
      return bank % BANKS_PER_GROUP;
    endfunction

    function automatic void reference_reset();
      for (int unsigned b = 0; b < BANKS; b++) begin
        bank_refreshes[b] = 0;
        window_refreshes[b] = 0;
        spill[b] = 0;
        pending[b] = 1'b0;
        raa[b] = dram_ready ? RAA_MAX : 0;
        last_act[b] = -100;
        victim[b].delete();
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          entry_valid[b][e] = 1'b0;
          entry_row[b][e] = 0;
          entry_count[b][e] = 0;
        end
      end
      for (int unsigned r = 0; r < RANKS; r++) begin
        rank_same_bank[r] = 1'b0;
        refab_count[r] = 0;
        refsb_next[r] = 0;
        maint_issued[r] = 0;
        settle_until[r] = 0;
        shown[r] = 1'b0;
        issue_at[r] = 0;
        max_owed_seen[r] = 0;
        recovered[r] = 1'b0;
        recovering[r] = dram_ready;
        limit_seen[r] = limit_of_postpone();
        batch[r] = 1'b0;
        acted[r] = dram_ready;
        guard_on[r] = dram_ready;
        guard_lag_until[r] = -1;
        guard_check_from[r] = now + 1;
        window_log2_seen[r] = effective_log2(1'b0);
        for (int unsigned s = 0; s < SETS; s++) guard_refreshes[r][s] = 0;
        for (int unsigned s = 0; s < SETS; s++) refsb_count[r][s] = 0;
        for (int unsigned h = 0; h < HISTORY; h++) begin
          eligible_history[r][h] = '0;
          pending_history[r][h] = '0;
          rfm_history[r][h] = SETS;
        end
      end
    endfunction

    // Victim rule

    function automatic void victim_clear(int unsigned b, longint row);
      if (row >= 0 && row < longint'(ROWS)) victim[b].delete(int'(row));
    endfunction

    function automatic void victim_act(int unsigned b, int unsigned row);
      for (int side = -1; side <= 1; side += 2) begin
        longint v = longint'(row) + side;
        if (v >= 0 && v < longint'(ROWS)) begin
          int unsigned count = victim[b].exists(int'(v)) ? victim[b][int'(v)] + 1 : 1;
          victim[b][int'(v)] = count;
          if (count > max_victim) begin
            max_victim = count;
            max_victim_bank = b;
            max_victim_row = int'(v);
          end
          if (victim_limit != 0 && count == victim_limit + 1) over_limit++;
        end
      end
    endfunction

    function automatic void victim_refresh(int unsigned b, int unsigned k);
      int unsigned r = b / BANKS_PER_RANK;
      int unsigned rows = ROWS / period(r);
      int unsigned base = rows * (k % period(r));
      for (int unsigned i = 0; i < rows; i++) victim_clear(b, longint'(base) + longint'(i));
    endfunction

    // Bank refresh: RAA, victim rows and the table window
    function automatic void empty_table(int unsigned b);
      spill[b] = 0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_valid[b][e] = 1'b0;
        entry_count[b][e] = 0;
      end
    endfunction

    function automatic void bank_refresh(int unsigned b);
      victim_refresh(b, bank_refreshes[b]);
      bank_refreshes[b]++;
      window_refreshes[b]++;
      raa[b] = (raa[b] > cfg.raaimt) ? raa[b] - cfg.raaimt : 0;
      if (window_refreshes[b] % window(b / BANKS_PER_RANK) == 0) empty_table(b);
    endfunction

    // Guard start at a restart, unless the rank has taken no ACT since a reset with the DRAM
    // uninitialized
    function automatic void guard_restart(int unsigned r);
      if (!acted[r]) return;
      guard_on[r] = 1'b1;
      guard_starts++;
      for (int unsigned s = 0; s < SETS; s++) guard_refreshes[r][s] = 0;
      guard_check_from[r] = now + 3;
    endfunction

    function automatic void guard_refresh(int unsigned r, int unsigned set, bit all_sets);
      bit done = 1'b1;
      if (!guard_on[r]) return;
      for (int unsigned s = 0; s < SETS; s++) begin
        if (all_sets || s == set) guard_refreshes[r][s]++;
        done &= guard_refreshes[r][s] >= period(r);
      end
      if (done) begin
        guard_on[r] = 1'b0;
        guard_ends++;
        guard_lag_until[r] = now + 1;
        guard_check_from[r] = now + 3;
      end
    endfunction

    function automatic bit guarded(int unsigned r);
      return guard_on[r] || now <= guard_lag_until[r];
    endfunction

    // A window restart empties the rank's tables, restarts its window counts and starts the guard
    function automatic void window_restart(int unsigned r);
      window_log2_seen[r] = effective_log2(rank_same_bank[r]);
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
        window_refreshes[bank_index(r, k)] = 0;
        empty_table(bank_index(r, k));
      end
      guard_restart(r);
    endfunction

    // A new WINDOW_LOG2 restarts every rank whose effective window it changes
    function automatic void window_change();
      for (int unsigned r = 0; r < RANKS; r++)
        if (effective_log2(rank_same_bank[r]) != window_log2_seen[r]) window_restart(r);
    endfunction

    // A rank that takes a new refresh mode restarts its windows
    function automatic void take_mode(int unsigned r);
      rank_same_bank[r] = cfg.ref_same_bank;
      refsb_next[r] = 0;
      window_restart(r);
    endfunction

    // Sampler
    function automatic logic [31:0] lfsr_step(logic [31:0] state, logic [31:0] taps);
      return {^(state & taps), state[31:1]};
    endfunction

    // Each LFSR leaps 16 steps a cycle
    function automatic logic [31:0] lfsr_cycle(logic [31:0] state, logic [31:0] taps);
      for (int unsigned i = 0; i < LFSR_STEPS_PER_CYCLE; i++) state = lfsr_step(state, taps);
      return state;
    endfunction

    // Table update for one ACT, and the posts it makes
    function automatic void table_act(int unsigned b, int unsigned row, bit sampled);
      int unsigned hit = ENTRIES;
      int unsigned free = ENTRIES;
      int unsigned count;
      bit untracked;
      bit post;
      for (int unsigned e = 0; e < ENTRIES; e++)
        if (entry_valid[b][e] && entry_row[b][e] == row && hit == ENTRIES) hit = e;
      untracked = (hit == ENTRIES);
      if (!untracked) begin
        entry_count[b][hit]++;
        count = entry_count[b][hit];
      end else begin
        for (int unsigned e = 0; e < ENTRIES; e++)
          if (entry_count[b][e] == spill[b] && free == ENTRIES) free = e;
        if (free != ENTRIES) begin
          entry_valid[b][free] = 1'b1;
          entry_row[b][free] = row;
          entry_count[b][free] = spill[b] + 1;
          count = entry_count[b][free];
        end else begin
          spill[b]++;
          count = spill[b];
        end
      end
      // A posting entry returns to the spillover count at its DRFM, so an entry equal to the
      // spillover count is always there and the spillover count stops at POST_LEVEL - 1. From
      // there every untracked ACT posts through the entry it takes. The specification counts
      // saturation posts only once the spillover count has reached POST_LEVEL, which then never
      // happens, and the architecture counts every post of an untracked row. Both counts are
      // kept, and the DUT's count must lie between them.
      post = cfg.drfm_enable && count >= cfg.post_level;
      if (post && untracked) sat_loose++;
      if (post && untracked && (free == ENTRIES ? spill[b] - 1 : spill[b]) >= cfg.post_level)
        sat_strict++;

      // Under the guard the post level is 1, and such posts are not saturation posts
      if (cfg.drfm_enable && !post && guarded(b / BANKS_PER_RANK)) begin
        post = 1'b1;
        guard_posts++;
      end

      if (pending[b]) begin
        fail($sformatf("bench fault: ACT to bank %0d while its DRFM is pending", b));
        return;
      end
      if (post) begin
        table_posts++;
      end else if (sampled && cfg.drfm_enable) begin
        sampler_posts++;
        post = 1'b1;
      end
      if (post) begin
        posts++;
        pending[b] = 1'b1;
        pending_row[b] = row;
        pending_since[b] = now;
      end
    endfunction

    function automatic void drfm_done(int unsigned b, int unsigned row);
      if (!pending[b] || pending_row[b] != row) begin
        fail($sformatf("DRFM of bank %0d row 0x%04h issued with no such post pending", b, row));
        return;
      end
      pending[b] = 1'b0;
      drfm_issued++;
      for (int unsigned e = 0; e < ENTRIES; e++)
        if (entry_valid[b][e] && entry_row[b][e] == row) entry_count[b][e] = spill[b];
      victim_clear(b, longint'(row) - 1);
      victim_clear(b, longint'(row) + 1);
    endfunction

    // Sampler reference. The state is rebuilt from reset at the end of a run, so only the ACT
    // cycles and the seed loads are kept here.
    logic [31:0] lfsr_a;
    logic [31:0] lfsr_b;

    // Apply one broadcast command to the reference. Sampling is decided later for the sampler
    // test, so the reference takes the sampled flag from the DUT's own post in that test only.
    function automatic void reference_command(issue_t c, bit sampled);
      int unsigned r = c.rank;
      int unsigned b = bank_index(c.rank, c.bank);
      case (c.cmd)
        CMD_ACT: begin
          acts++;
          acted[r] = 1'b1;
          last_act[b] = now;
          raa[b] = (raa[b] < RAA_MAX) ? raa[b] + 1 : RAA_MAX;
          victim_act(b, c.row);
          act_cycle.push_back(now);
          act_row_of.push_back(c.row);
          act_bank_of.push_back(b);
          act_sampled.push_back(1'b0);
          if (!trust_dut_posts) table_act(b, c.row, sampled);
        end
        CMD_REFAB: begin
          refab_count[r]++;
          for (int unsigned k = 0; k < BANKS_PER_RANK; k++) bank_refresh(bank_index(r, k));
          guard_refresh(r, 0, 1'b1);
        end
        CMD_REFSB: begin
          int unsigned s = set_of(c.bank);
          if (s != refsb_next[r])
            fail($sformatf("REFsb of set %0d, set %0d is next in order", s, refsb_next[r]));
          refsb_next[r] = (s + 1) % SETS;
          refsb_count[r][s]++;
          for (int unsigned g = 0; g < BANK_GROUPS; g++)
            bank_refresh(bank_index(r, g * BANKS_PER_GROUP + s));
          guard_refresh(r, s, 1'b0);
        end
        CMD_RFM: begin
          int unsigned s = set_of(c.bank);
          for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
            int unsigned k = bank_index(r, g * BANKS_PER_GROUP + s);
            raa[k] = (raa[k] > cfg.raaimt) ? raa[k] - cfg.raaimt : 0;
          end
        end
        CMD_DRFM: drfm_done(b, c.row);
        default: ;
      endcase
    endfunction

    // RFM the reference asks for in a rank: the set whose highest counter is largest, lower set on
    // a tie, once a bank is at RAAIMT
    function automatic int unsigned rfm_set(int unsigned r, output bit due, output bit urgent);
      int unsigned best_set = 0;
      int unsigned best = 0;
      due = 1'b0;
      urgent = 1'b0;
      for (int unsigned s = 0; s < SETS; s++) begin
        int unsigned top = 0;
        for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
          int unsigned k = raa[bank_index(r, g * BANKS_PER_GROUP + s)];
          if (k > top) top = k;
        end
        if (top > best) begin
          best = top;
          best_set = s;
        end
      end
      if (cfg.rfm_enable && best >= cfg.raaimt) begin
        due = 1'b1;
        urgent = best >= cfg.raammt;
      end
      return best_set;
    endfunction

    function automatic int unsigned owed_status(int unsigned r);
      return (r == 0) ? st.owed_r0 : st.owed_r1;
    endfunction

    // Refreshes paid since reset: every REFab, and one per round of REFsb over the four sets
    function automatic int unsigned refreshes_paid(int unsigned r);
      int unsigned low = refsb_count[r][0];
      for (int unsigned s = 1; s < SETS; s++) if (refsb_count[r][s] < low) low = refsb_count[r][s];
      return refab_count[r] + low;
    endfunction

    // Owed count of the reference: 16 at reset, one more per tREFI of the run. The timer's
    // phase against the bench's cycles is left free by up to TICK_SLACK cycles.
    function automatic int owed_reference(int unsigned r, int unsigned slack);
      longint age = now - reset_end - disabled_cycles - longint'(slack);
      longint due = (age <= 0 || tim.refi == 0) ? 0 : age * NCK_PER_CYCLE / tim.refi;
      longint owed = longint'(owed_start) + due - longint'(refreshes_paid(r));
      return (owed < 0) ? 0 : int'(owed);
    endfunction

    function automatic void check_owed(int unsigned r);
      int unsigned seen = owed_status(r);
      int high = owed_reference(r, 0);
      int low = owed_reference(r, TICK_SLACK);
      if (high > int'(OWED_STATUS_MAX)) high = OWED_STATUS_MAX;
      if (low > int'(OWED_STATUS_MAX)) low = OWED_STATUS_MAX;
      if (int'(seen) < low || int'(seen) > high) begin
        owed_mismatches++;
        fail($sformatf("rank %0d: STATUS.OWED reads %0d, the reference owes %0d to %0d", r, seen,
                       low, high));
      end
    endfunction

    function automatic logic [BANKS_PER_RANK-1:0] pending_mask(int unsigned r);
      logic [BANKS_PER_RANK-1:0] mask = '0;
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) mask[k] = pending[bank_index(r, k)];
      return mask;
    endfunction

    function automatic logic [CLASS_NONE-1:0] eligible(int unsigned r,
                                                       logic [BANKS_PER_RANK-1:0] banks);
      bit due = 1'b0;
      bit urgent = 1'b0;
      int unsigned owed = owed_status(r);
      logic [CLASS_NONE-1:0] mask = '0;
      if (cfg.rfm_enable) void'(rfm_set(r, due, urgent));
      // While REF_ENABLE is clear an owed refresh goes ahead of RFM and DRFM
      mask[CLASS_URGENT_REF] = owed >= limit_of_postpone() || (!cfg.ref_enable && owed != 0);
      mask[CLASS_URGENT_RFM] = due && urgent;
      mask[CLASS_DRFM] = banks != '0;
      mask[CLASS_RFM] = due;
      mask[CLASS_REF] = owed != 0 && (rank_same_bank[r] || batch[r]);
      return mask;
    endfunction

    function automatic class_e class_of(maint_t q);
      case (q.cmd)
        CMD_REFAB, CMD_REFSB:
        return (q.level == MAINT_URGENT || !cfg.ref_enable) ? CLASS_URGENT_REF : CLASS_REF;
        CMD_RFM: return (q.level == MAINT_URGENT) ? CLASS_URGENT_RFM : CLASS_RFM;
        CMD_DRFM: return CLASS_DRFM;
        default: return CLASS_NONE;
      endcase
    endfunction

    function automatic string pending_text(int unsigned r);
      string text = "";
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++)
        if (pending[bank_index(r, k)])
          text = {text, $sformatf(" (bank %0d row 0x%04h posted in cycle %0d)", k,
                                  pending_row[bank_index(r, k)], pending_since[bank_index(r, k)])};
      return text;
    endfunction

    function automatic string request_text(maint_t q);
      return $sformatf("%s level %0d bank %0d row 0x%04h", q.cmd.name(), q.level, q.bank, q.row);
    endfunction

    // Scheduler of the bench: maintenance after a random delay, ACTs from the patterns

    int unsigned maint_delay_max = 4;
    int unsigned drfm_delay = 0;
    int unsigned drfm_yields = 0;
    bit lazy_refresh = 1'b0;
    bit hold_refresh = 1'b0;
    bit commit = 1'b0;
    bit check_choice = 1'b1;
    bit trust_dut_posts = 1'b0;
    int unsigned spacing = SPACING;

    // Sampler test: the DUT's DRFM requests say which ACTs were sampled
    function automatic void dut_post(int unsigned r, int unsigned bank, int unsigned row);
      int unsigned b = bank_index(r, bank);
      for (int i = act_cycle.size() - 1; i >= 0; i--) begin
        if (act_bank_of[i] == b && act_row_of[i] == row) begin
          act_sampled[i] = 1'b1;
          break;
        end
      end
      if (!pending[b]) begin
        pending[b] = 1'b1;
        pending_row[b] = row;
        pending_since[b] = now;
        sampler_posts++;
        posts++;
      end
    endfunction

    function automatic void release_maint();
      for (int unsigned r = 0; r < RANKS; r++) issue_at[r] = now;
    endfunction

    // Checks on the requests and blocks, once per cycle before the bench drives its command
    function automatic void observe();
      for (int unsigned r = 0; r < RANKS; r++) begin
        maint_t q = req[r];
        int unsigned owed = owed_status(r);

        // The count starts above the limit after reset and is held to it once it is down
        check_owed(r);
        // A mode change restarts the unit's windows before the reference sees it take the mode
        if (now >= guard_check_from[r] && mode_settled(r) && st.guard[r] != guard_on[r])
          fail($sformatf("rank %0d: STATUS.GUARD reads %0d, the reference guard is %0s", r,
                         st.guard[r], guard_on[r] ? "on" : "off"));
        // A lower POSTPONE leaves the count above the new limit until it is paid, as a reset does
        if (limit_of_postpone() < limit_seen[r] && owed > limit_of_postpone()) recovered[r] = 1'b0;
        limit_seen[r] = limit_of_postpone();
        if (owed <= limit_of_postpone()) recovered[r] = 1'b1;
        if (owed == 0) recovering[r] = 1'b0;
        if (recovered[r] && owed > max_owed_seen[r]) max_owed_seen[r] = owed;
        if (recovered[r] && owed > limit_of_postpone())
          fail($sformatf("rank %0d owes %0d refreshes, limit %0d", r, owed, limit_of_postpone()));
        if (owed >= limit_of_postpone() && q.level != MAINT_URGENT
            && (q.cmd == CMD_REFAB || q.cmd == CMD_REFSB) && q.level != MAINT_IDLE)
          fail($sformatf("rank %0d owes %0d and shows %s below urgent", r, owed, request_text(q)));

        // A refresh is requested whenever one is owed
        batch[r] = owed != 0;
        if (!rank_same_bank[r] && !batch[r] && q.level != MAINT_IDLE && q.cmd == CMD_REFAB)
          fail($sformatf("rank %0d shows %s with %0d owed before its batch has started", r,
                         request_text(q), owed));

        // History of what the reference allows, newest first
        for (int unsigned h = HISTORY - 1; h > 0; h--) begin
          eligible_history[r][h] = eligible_history[r][h-1];
          pending_history[r][h] = pending_history[r][h-1];
          rfm_history[r][h] = rfm_history[r][h-1];
        end
        pending_history[r][0] = pending_mask(r);
        eligible_history[r][0] = eligible(r, pending_history[r][0]);
        if (cfg.rfm_enable) begin
          bit due;
          bit urgent;
          int unsigned s = rfm_set(r, due, urgent);
          rfm_history[r][0] = due ? s : SETS;
        end else begin
          rfm_history[r][0] = SETS;
        end

        if (now < settle_until[r]) continue;
        if (q.level == MAINT_IDLE) begin
          if (shown[r]) fail($sformatf("rank %0d dropped its request %s before issue", r,
                                       request_text(shown_req[r])));
          shown[r] = 1'b0;
          continue;
        end

        if (!shown[r] && !mode_settled(r)
            && ((q.cmd == CMD_REFSB && cfg.ref_same_bank) || (q.cmd == CMD_REFAB && !cfg.ref_same_bank)))
          take_mode(r);
        if (!shown[r] && q.cmd == CMD_REFSB && !rank_same_bank[r])
          fail($sformatf("rank %0d asks for %s in all-bank mode", r, request_text(q)));

        if (!shown[r]) begin
          class_e shown_class = class_of(q);
          logic [CLASS_NONE-1:0] stable = '1;
          logic [BANKS_PER_RANK-1:0] stable_pending = '1;
          shown[r] = 1'b1;
          shown_req[r] = q;
          issue_at[r] = now + rand_below(maint_delay_max + 1);
          // A DRFM waits for its bank to close after the posting ACT
          if (q.cmd == CMD_DRFM && issue_at[r] < pending_since[bank_index(r, q.bank)] + drfm_delay)
            issue_at[r] = pending_since[bank_index(r, q.bank)] + drfm_delay;

          // Higher classes and lower pending banks that were due in every cycle of the history
          for (int unsigned h = 0; h < HISTORY; h++) begin
            stable &= eligible_history[r][h];
            stable_pending &= pending_history[r][h];
          end

          // One bank must have been pending throughout, because a post reaches the request only
          // from the sixth cycle after its ACT, and posts of other banks may come and go meanwhile
          stable[CLASS_DRFM] = stable_pending != '0;
          if (shown_class == CLASS_NONE) begin
            fail($sformatf("rank %0d shows an unknown request %s", r, request_text(q)));
          end else if (check_choice) begin
            for (int unsigned k = 0; k < shown_class; k++)
              if (stable[k])
                fail($sformatf("rank %0d shows %s while class %0d has been due%s", r, request_text(q),
                               k, pending_text(r)));
          end
          if (q.cmd == CMD_DRFM && !trust_dut_posts) begin
            int unsigned b = bank_index(r, q.bank);
            if (!pending[b] || pending_row[b] != q.row)
              fail($sformatf("rank %0d asks for %s, which no post left pending", r, request_text(q)));
            else if (check_choice)
              for (int unsigned k = 0; k < q.bank; k++)
                if (stable_pending[k])
                  fail($sformatf("rank %0d asks for %s while bank %0d has been pending", r,
                                 request_text(q), k));
          end
          if (q.cmd == CMD_DRFM && trust_dut_posts) dut_post(r, q.bank, q.row);
          if (q.cmd == CMD_REFSB && q.bank[BA_W-1:0] != refsb_next[r])
            fail($sformatf("rank %0d asks for %s, set %0d is next", r, request_text(q),
                           refsb_next[r]));
          if (q.cmd == CMD_RFM) begin
            bit seen = 1'b0;
            for (int unsigned h = 0; h < HISTORY; h++) seen |= (rfm_history[r][h] == q.bank[BA_W-1:0]);
            if (!seen)
              fail($sformatf("rank %0d asks for %s, the reference asks for set %0d", r,
                             request_text(q), rfm_history[r][0]));
          end
        end else if (shown_req[r].cmd == CMD_DRFM && class_of(q) == CLASS_URGENT_REF) begin
          // The held DRFM gave way, and its bank stays pending
          drfm_yields++;
          shown_req[r] = q;
          issue_at[r] = now + rand_below(maint_delay_max + 1);
          if (q.cmd == CMD_REFSB && q.bank[BA_W-1:0] != refsb_next[r])
            fail($sformatf("rank %0d asks for %s, set %0d is next", r, request_text(q),
                           refsb_next[r]));
        end else if (q.cmd != shown_req[r].cmd || q.bank != shown_req[r].bank
                     || (q.cmd == CMD_DRFM && q.row != shown_req[r].row)) begin
          fail($sformatf("rank %0d changed its request from %s to %s before issue", r,
                         request_text(shown_req[r]), request_text(q)));
          shown_req[r] = q;
        end
        if (q.cmd == CMD_DRFM && owed >= limit_of_postpone())
          fail($sformatf("rank %0d shows %s with %0d refreshes owed, limit %0d", r,
                         request_text(q), owed, limit_of_postpone()));
      end

      // A bank whose DRFM has been pending a few cycles takes no ACT, and neither does a bank that
      // an owed refresh covers
      for (int unsigned b = 0; b < BANKS; b++) begin
        int unsigned r = b / BANKS_PER_RANK;
        if (mode_settled(r) && now >= settle_until[r] && refresh_blocks(r, b % BANKS_PER_RANK)
            && !act_block[b])
          fail($sformatf("bank %0d is open to ACTs with %0d refreshes owed, set %0d next", b,
                         owed_status(r), refsb_next[r]));
        if (pending[b] && now - pending_since[b] >= HISTORY && !act_block[b])
          fail($sformatf("bank %0d has a DRFM pending since cycle %0d and is not blocked", b,
                         pending_since[b]));
        if (cfg.rfm_enable && raa[b] >= cfg.raammt && now - last_act[b] >= HISTORY
            && !act_block[b])
          fail($sformatf("bank %0d at RAA %0d, RAAMMT %0d, is not blocked", b, raa[b], cfg.raammt));
      end
    endfunction

    // ACT candidates come from the pattern generator, set per test

    pattern_t patterns[$];
    int unsigned background_pct = 0;
    int unsigned pattern_rr = 0;

    // Input contract of the unit: no ACT to a bank in the four cycles after its last ACT, nor to
    // a bank that a shown or owed refresh, a shown RFM, its own DRFM or RAAMMT blocks. The bench
    // takes the union of the unit's act_block and its own reference, so a block that the unit
    // fails to show still holds the stimulus back.
    function automatic bit refresh_blocks(int unsigned r, int unsigned k);
      int unsigned owed = owed_status(r);
      int unsigned set = set_of(k);
      if (owed == 0) return 1'b0;
      if (recovering[r] || !cfg.ref_enable) return 1'b1;
      if (!rank_same_bank[r]) return batch[r];
      return owed > 1 || owed >= limit_of_postpone() || set == refsb_next[r];
    endfunction

    function automatic bit request_covers(maint_t q, int unsigned k);
      if (q.level == MAINT_IDLE) return 1'b0;
      case (q.cmd)
        CMD_REFAB: return 1'b1;
        CMD_REFSB, CMD_RFM: return q.bank[BA_W-1:0] == set_of(k);
        CMD_DRFM: return q.bank == k;
        default: return 1'b0;
      endcase
    endfunction

    function automatic bit act_allowed(int unsigned b);
      int unsigned r = b / BANKS_PER_RANK;
      int unsigned k = b % BANKS_PER_RANK;
      bit own_drfm = pending[b] || (req[r].level != MAINT_IDLE && req[r].cmd == CMD_DRFM
                                    && req[r].bank == k);
      if (now - last_act[b] <= ACT_HOLD || !mode_settled(r)) return 1'b0;
      if (cfg.rfm_enable && raa[b] >= cfg.raammt) return 1'b0;
      if (refresh_blocks(r, k)) return 1'b0;
      if (request_covers(req[r], k) && req[r].cmd != CMD_DRFM) return 1'b0;
      return !own_drfm && !act_block[b];
    endfunction

    function automatic string block_text(int unsigned b);
      int unsigned r = b / BANKS_PER_RANK;
      return $sformatf("bank %0d: act_block %0d, %0d refreshes owed, %s, RAA %0d, last ACT in cycle %0d",
                       b, act_block[b], owed_status(r), request_text(req[r]), raa[b], last_act[b]);
    endfunction

    function automatic bit bank_ready(int unsigned b);
      return act_allowed(b) && now - last_act[b] >= spacing;
    endfunction

    function automatic int unsigned draw_budget();
      int unsigned p = cfg.post_level;
      case (rand_below(5))
        0, 1: return (p > 1) ? p - 1 : 0;
        2: return p + p / 2;
        3: return 2 * p;
        default: return p / 2;
      endcase
    endfunction

    function automatic bit pattern_act(int unsigned i, output issue_t c);
      pattern_t pat = patterns[i];
      int unsigned b = bank_index(pat.rank, pat.bank);
      int unsigned id = window_refreshes[b] / window(pat.rank);
      int unsigned phase = window_refreshes[b] % window(pat.rank);
      c = '0;
      if (!bank_ready(b)) return 1'b0;
      if (id != pat.window_id || pat.budget.size() == 0) begin
        pat.window_id = id;
        pat.budget.delete();
        foreach (pat.rows[k])
          pat.budget.push_back((pat.tight && cfg.post_level > 1) ? cfg.post_level - 1 : draw_budget());
      end
      if (pat.straddle && phase >= window(pat.rank) / 8
          && phase < window(pat.rank) - window(pat.rank) / 8) begin
        patterns[i] = pat;
        return 1'b0;
      end
      c.valid = 1'b1;
      c.cmd = CMD_ACT;
      c.rank = pat.rank;
      c.bank = pat.bank;
      if (rand_below(100) < pat.filler_pct) begin
        c.row = ROW_W'(rand_below(ROWS));
        patterns[i] = pat;
        return 1'b1;
      end
      for (int unsigned k = 0; k < pat.rows.size(); k++) begin
        int unsigned j = (pat.next + k) % pat.rows.size();
        if (pat.budget[j] != 0) begin
          pat.budget[j]--;
          pat.next = j + 1;
          c.row = ROW_W'(pat.rows[j]);
          patterns[i] = pat;
          return 1'b1;
        end
      end
      patterns[i] = pat;
      return 1'b0;
    endfunction

    function automatic bit next_act(output issue_t c);
      c = '0;
      for (int unsigned k = 0; k < patterns.size(); k++) begin
        int unsigned i = (pattern_rr + k) % patterns.size();
        if (pattern_act(i, c)) begin
          pattern_rr = i + 1;
          return 1'b1;
        end
      end
      if (rand_below(100) < background_pct) begin
        int unsigned r = rand_below(RANKS);
        int unsigned k = rand_below(BANKS_PER_RANK);
        if (bank_ready(bank_index(r, k))) begin
          c.valid = 1'b1;
          c.cmd = CMD_ACT;
          c.rank = r;
          c.bank = k;
          c.row = ROW_W'(rand_below(ROWS));
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Directed ACTs, used before the pattern generator when present
    issue_t directed[$];

    function automatic bit maint_command(output issue_t c);
      c = '0;
      for (int unsigned k = 0; k < RANKS; k++) begin
        int unsigned r = (now % 2 == 0) ? k : RANKS - 1 - k;
        maint_t q = shown_req[r];
        if (!shown[r] || now < issue_at[r]) continue;
        if (lazy_refresh && (q.cmd == CMD_REFAB || q.cmd == CMD_REFSB)
            && req[r].level != MAINT_URGENT)
          continue;
        if (hold_refresh && (q.cmd == CMD_REFAB || q.cmd == CMD_REFSB)) continue;
        // A timing commit presents a shown request only once it is urgent
        if (commit && req[r].level != MAINT_URGENT) continue;
        c.valid = 1'b1;
        c.cmd = q.cmd;
        c.rank = r;
        c.bank = q.bank;
        c.row = q.row;
        shown[r] = 1'b0;
        settle_until[r] = now + SETTLE;
        maint_issued[r]++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    bit assume_sampled = 1'b0;

    // Checks at the end of every run
    function automatic void check_posts();
      int unsigned left = 0;
      for (int unsigned b = 0; b < BANKS; b++) if (pending[b]) left++;
      if (left != 0) fail($sformatf("%0d posted DRFMs were never asked for", left));
      if (st.drfm_count != 16'(drfm_issued) && drfm_issued < 16'hFFFF)
        fail($sformatf("DRFM count %0d, the bench issued %0d", st.drfm_count,
                       drfm_issued));
    endfunction

    // Replays the two LFSRs from reset in bench cycles, with the seed loads, and compares the ACTs
    // from first to last (exclusive) with the DUT's choice at a fixed offset. A load takes effect
    // in the cycle after its pulse.
    function automatic int sampler_offset(int first, int last, output int unsigned mismatches);
      longint span = act_cycle[last-1] + 8 - reset_end;
      logic [31:0] a[$];
      logic [31:0] b[$];
      logic [31:0] state_a = SEED_A_RESET;
      logic [31:0] state_b = SEED_B_RESET;
      int best = -99;
      mismatches = 32'hFFFF_FFFF;
      for (longint k = 0; k <= span; k++) begin
        longint at = reset_end + k;
        a.push_back(state_a);
        b.push_back(state_b);
        state_a = lfsr_cycle(state_a, TAPS_A);
        state_b = lfsr_cycle(state_b, TAPS_B);
        foreach (seed_load_cycle[0][i]) if (seed_load_cycle[0][i] == at) state_a = seed_load_value[0][i];
        foreach (seed_load_cycle[1][i]) if (seed_load_cycle[1][i] == at) state_b = seed_load_value[1][i];
      end
      for (int offset = -3; offset <= 3; offset++) begin
        int unsigned wrong = 0;
        for (int i = first; i < last; i++) begin
          longint k = act_cycle[i] - reset_end + offset;
          bit predicted = (k >= 0) && (((a[k] ^ b[k]) & 32'hFFFF) < cfg.sampler_prob);
          if (predicted != act_sampled[i]) wrong++;
        end
        if (wrong < mismatches) begin
          mismatches = wrong;
          best = offset;
        end
      end
      return best;
    endfunction

  endclass

  bench_c bench = new();

  // One cycle: check the outputs, drive the broadcast, update the reference. The cycle runs in a
  // process of its own, and step() only starts it, because Verilator would otherwise copy the
  // whole reference into every caller and the build would take many minutes.
  event step_go;
  event step_done;

  initial begin
    forever begin
      issue_t c;
      bit have;
      @(step_go);
      @(negedge clk);
      bench.now = now;
      bench.cfg = cfg;
      bench.tim = tim;
      for (int unsigned r = 0; r < RANKS; r++) bench.req[r] = maint_bus.req[r];
      bench.act_block = maint_bus.act_block;
      bench.st = cfg_bus.refresh_st;
      bench.commit = commit_req;
      bench.observe();
      if (!cfg.ref_enable) bench.disabled_cycles++;
      have = bench.maint_command(c);
      if (!have && bench.directed.size() != 0) begin
        if (bench.directed[0].cmd != CMD_ACT
            || bench.bank_ready(bench.bank_index(bench.directed[0].rank, bench.directed[0].bank))) begin
          c = bench.directed.pop_front();
          have = 1'b1;
        end
      end
      if (!have) have = bench.next_act(c);
      if (have && c.cmd == CMD_ACT && !bench.act_allowed(bench.bank_index(c.rank, c.bank))) begin
        bench.fail($sformatf("bench fault: ACT to rank %0d bank %0d held back (%s)", c.rank, c.bank,
                             bench.block_text(bench.bank_index(c.rank, c.bank))));
        have = 1'b0;
      end
      issue_bus.slot[0] = have ? c : '0;
      issue_bus.slot[1] = '0;
      if (have) bench.reference_command(c, bench.assume_sampled);
      @(posedge clk);
      #1;
      pulse = '0;
      now++;
      ->step_done;
    end
  end

  task automatic step();
    ->step_go;
    @(step_done);
  endtask

  task automatic run(longint cycles);
    repeat (cycles) step();
  endtask

  task automatic run_refreshes(int unsigned count);
    while (bench.bank_refreshes[0] < count) step();
  endtask

  // Reset with the PHY already up, as after a controller reset, or with phy_init_done low until
  // reset ends, as at power-up. The register file resets with the unit, so the unit leaves reset
  // in all-bank mode and a test sets its mode afterwards.
  task automatic reset_unit(bit dram_ready = 1'b1);
    if (cfg.ref_same_bank) bench.fail("bench fault: REF_SAME_BANK set during reset");
    cfg.ref_same_bank = 1'b0;
    phy_init_done = dram_ready;
    bench.dram_ready = dram_ready;
    bench.owed_start = dram_ready ? OWED_RESET : 0;
    rst_n = 1'b0;
    issue_bus.slot[0] = '0;
    issue_bus.slot[1] = '0;
    repeat (4) @(posedge clk);
    #1;
    bench.cfg = cfg;
    bench.tim = tim;
    bench.now = now;
    bench.reference_reset();
    bench.disabled_cycles = 0;
    rst_n = 1'b1;
    phy_init_done = 1'b1;
    reset_end = now;
    bench.reset_end = now;
  endtask

  // RFMs and owed refreshes after reset, until every counter is below RAAIMT
  // and no refresh is owed
  task automatic drain_reset_counts();
    int unsigned guard = 0;
    bit busy = 1'b1;
    bench.maint_delay_max = 0;
    while (busy && guard < 100_000) begin
      busy = 1'b0;
      for (int unsigned r = 0; r < RANKS; r++) begin
        bit due;
        bit urgent;
        void'(bench.rfm_set(r, due, urgent));
        busy |= due || bench.owed_status(r) != 0 ||
            (maint_bus.req[r].level != MAINT_IDLE && maint_bus.req[r].cmd == CMD_RFM);
      end
      step();
      guard++;
    end
    if (busy) bench.fail("RFMs or refreshes still due 100000 cycles after reset");
    run(8);
  endtask

  task automatic drain();
    int unsigned guard = 0;
    bench.patterns.delete();
    bench.background_pct = 0;
    while (guard < 2000) begin
      bit any = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) any |= bench.pending[b];
      if (!any) break;
      step();
      guard++;
    end
    run(8);
  endtask

  // Refresh: owed count at the limit after reset, the request at once urgent, and the count
  // kept against time when the bench waits for every refresh to turn urgent. Same-bank mode is
  // set after reset, and a rank takes it once it has paid what reset left owed.
  task automatic test_refresh(bit same_bank);
    int unsigned paid;
    int unsigned low;
    longint due;
    int unsigned owed;
    int unsigned guard = 0;
    default_config();
    tim.refi = 16'd400;
    reset_unit();
    bench.maint_delay_max = 1_000_000;
    repeat (3) step();
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (bench.owed_status(r) != OWED_STATUS_MAX)
        bench.fail($sformatf("rank %0d: STATUS.OWED reads %0d after reset, expected %0d for 16 owed",
                       r, bench.owed_status(r), OWED_STATUS_MAX));
      if (maint_bus.req[r].level != MAINT_URGENT || maint_bus.req[r].cmd != CMD_REFAB)
        bench.fail($sformatf("rank %0d shows %s after reset, expected an urgent REFab", r,
                       bench.request_text(maint_bus.req[r])));
    end

    bench.maint_delay_max = 2;
    bench.release_maint();
    if (same_bank) begin
      cfg.ref_same_bank = 1'b1;
      while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
        step();
        guard++;
      end
      if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    end

    bench.lazy_refresh = 1'b1;
    run(100 * 100);
    due = (now - reset_end) * NCK_PER_CYCLE / tim.refi;
    for (int unsigned r = 0; r < RANKS; r++) begin
      low = bench.refsb_count[r][0];
      for (int unsigned s = 1; s < SETS; s++)
        if (bench.refsb_count[r][s] < low) low = bench.refsb_count[r][s];
      paid = bench.refab_count[r] + low;
      owed = bench.owed_status(r);
      $display("RESULT refresh rank %0d: %0d refreshes due since reset, %0d paid, %0d owed, at most %0d owed after recovery",
               r, due + OWED_RESET, paid, owed, bench.max_owed_seen[r]);
      if (paid + owed > due + OWED_RESET + 1 || paid + owed + 1 < due + OWED_RESET)
        bench.fail($sformatf("rank %0d paid %0d and owes %0d, but %0d refreshes fell due", r, paid, owed,
                       due + OWED_RESET));
      if (bench.max_owed_seen[r] != bench.limit_of_postpone())
        bench.fail($sformatf("rank %0d owed at most %0d while refreshes waited to turn urgent", r,
                       bench.max_owed_seen[r]));
    end
  endtask

  // Victim rule over one full row period, with double-sided, many-sided, wide and straddling
  // patterns and background ACTs. The limit is the lowest unsaturated one for the bench's rate.
  // The double-sided and straddling aggressors take POST_LEVEL - 1 ACTs in every window, which is
  // the most that never posts, so their victims come close to T. The others draw their counts
  // per window at random, around the post level.
  task automatic test_hammer(bit same_bank, bit saturate);
    int unsigned windows;
    int unsigned rows_total;
    int unsigned refreshes;
    pattern_t pat;
    default_config();
    tim.refi = same_bank ? 16'd144 : 16'd128;
    if (saturate) begin
      cfg.frt_window_log2 = same_bank ? 4'd14 : 4'd13;
      cfg.post_level = 20'd16;
    end else begin
      cfg.frt_window_log2 = 4'd6;
      cfg.post_level = same_bank ? 20'd28 : 20'd24;
    end
    reset_unit(1'b0);
    cfg.ref_same_bank = same_bank;
    windows = bench.period_of_mode(same_bank) / bench.window_of_mode(same_bank) + 1;
    bench.victim_limit = 2 * windows * cfg.post_level;
    bench.maint_delay_max = 3;

    pat.window_id = 0;
    pat.next = 0;
    pat.straddle = 0;
    pat.tight = !saturate;
    pat.filler_pct = saturate ? 60 : 0;
    pat.rank = 0;
    pat.bank = 3;
    pat.rows = '{1000, 1002};
    bench.patterns.push_back(pat);
    pat.filler_pct = 0;
    pat.tight = 0;
    pat.rank = 1;
    pat.bank = 10;
    pat.rows.delete();
    for (int unsigned i = 0; i < 10; i++) pat.rows.push_back(20000 + 2 * i);
    bench.patterns.push_back(pat);
    pat.rank = 0;
    pat.bank = 17;
    pat.rows.delete();
    for (int unsigned i = 0; i < 24; i++) pat.rows.push_back(40000 + 2 * i);
    bench.patterns.push_back(pat);
    pat.rank = 1;
    pat.bank = 30;
    pat.straddle = 1;
    pat.tight = !saturate;
    pat.rows = '{60001, 60003};
    bench.patterns.push_back(pat);
    bench.background_pct = 20;

    refreshes = saturate ? bench.period_of_mode(same_bank) / 8
                         : bench.period_of_mode(same_bank) + bench.window_of_mode(same_bank);
    run_refreshes(refreshes);
    drain();
    bench.check_posts();

    $display(
        "RESULT %s: max victim count %0d (bank %0d row 0x%04h) against T %0d, %0d steps over, POST_LEVEL %0d, window %0d, R %0d, %0d refreshes of bank 0, %0d ACT, %0d posts (%0d table), %0d saturation posts counted (bench %0d to %0d), %0d DRFM",
        test_name, bench.max_victim, bench.max_victim_bank, bench.max_victim_row, bench.victim_limit, bench.over_limit,
        cfg.post_level, bench.window(), bench.period(), bench.bank_refreshes[0], bench.acts, bench.posts, bench.table_posts,
        cfg_bus.refresh_st.frt_sat_count, bench.sat_strict, bench.sat_loose, bench.drfm_issued);
    if (bench.over_limit != 0 || bench.max_victim > bench.victim_limit)
      bench.fail($sformatf("max victim count %0d passes T %0d", bench.max_victim, bench.victim_limit));
    if (bench.table_posts == 0) bench.fail("no table post in the run");
    if (saturate) begin
      if (!cfg_bus.refresh_st.frt_sat || cfg_bus.refresh_st.frt_sat_count == 0
          || cfg_bus.refresh_st.frt_sat_count < 16'(bench.sat_strict)
          || cfg_bus.refresh_st.frt_sat_count > 16'(bench.sat_loose) || bench.sat_loose == 0)
        bench.fail($sformatf("saturation: status %0d, count %0d, expected %0d to %0d",
                       cfg_bus.refresh_st.frt_sat, cfg_bus.refresh_st.frt_sat_count, bench.sat_strict,
                       bench.sat_loose));
    end else if (cfg_bus.refresh_st.frt_sat || bench.sat_loose != 0) begin
      bench.fail($sformatf("saturation below the unsaturated limit: status %0d, count %0d, bench %0d",
                     cfg_bus.refresh_st.frt_sat, cfg_bus.refresh_st.frt_sat_count, bench.sat_loose));
    end
  endtask

  function automatic issue_t act_of(int unsigned rank, int unsigned bank, int unsigned row);
    issue_t c = '0;
    c.valid = 1'b1;
    c.cmd = CMD_ACT;
    c.rank = rank;
    c.bank = bank;
    c.row = ROW_W'(row);
    return c;
  endfunction

  task automatic play_directed();
    int unsigned guard = 0;
    while (bench.directed.size() != 0 && guard < 5000) begin
      step();
      guard++;
    end
    if (bench.directed.size() != 0) begin
      bench.fail($sformatf("%0d directed ACTs found their banks blocked for 5000 cycles (%s)",
                     bench.directed.size(),
                     bench.block_text(bench.bank_index(bench.directed[0].rank, bench.directed[0].bank))));
      bench.directed.delete();
    end
  endtask

  // A refresh that falls due while the rank shows a DRFM is pending all the same. The rank
  // shows one request, so act_block must close every bank of the rank while the DRFM waits. Once
  // the refresh turns urgent the DRFM gives way, and its bank stays blocked until it issues.
  task automatic test_refresh_behind_drfm();
    int unsigned guard = 0;
    int unsigned open = 0;
    default_config();
    cfg.sampler_enable = 1'b1;
    cfg.sampler_prob = 16'hFFFF;
    cfg.post_level = 20'hF_FFFF;
    tim.refi = 16'd2000;
    reset_unit();
    bench.maint_delay_max = 0;
    run(60);
    if (bench.owed_status(0) != 0) bench.fail("rank 0 still owes refreshes after the reset ones");

    bench.maint_delay_max = 1_000_000;
    bench.assume_sampled = 1'b1;
    bench.directed.push_back(act_of(0, 5, 300));
    play_directed();
    bench.assume_sampled = 1'b0;
    while (bench.owed_status(0) < bench.limit_of_postpone() - 1 && guard < 10_000) begin
      step();
      guard++;
    end
    run(4);
    if (!bench.shown[0] || bench.shown_req[0].cmd != CMD_DRFM || bench.shown_req[0].bank != 5)
      bench.fail($sformatf("rank 0 shows %s, expected the DRFM of bank 5",
                     bench.request_text(maint_bus.req[0])));
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++)
      open += !maint_bus.act_block[k] && !bench.request_covers(maint_bus.req[0], k);
    $display("RESULT refresh_behind_drfm: rank 0 owes %0d, shows %s, %0d banks open to ACTs",
             bench.owed_status(0), bench.request_text(maint_bus.req[0]), open);
    if (bench.owed_status(0) < bench.limit_of_postpone() - 1)
      bench.fail("the refresh never came within one of the limit while the DRFM waited");
    else if (open != 0)
      bench.fail($sformatf("rank 0 owes %0d refreshes, but %0d of its banks are open to ACTs (act_block 0x%08h)",
                     bench.owed_status(0), open, maint_bus.act_block[BANKS_PER_RANK-1:0]));

    // The next tick makes the refresh urgent
    guard = 0;
    while (bench.owed_status(0) < bench.limit_of_postpone() && guard < 10_000) begin
      step();
      guard++;
    end
    run(2);
    $display("RESULT refresh_behind_drfm: rank 0 owes %0d, shows %s, bank 5 act_block %0d, %0d yields",
             bench.owed_status(0), bench.request_text(maint_bus.req[0]), maint_bus.act_block[5],
             bench.drfm_yields);
    if (maint_bus.req[0].cmd != CMD_REFAB || maint_bus.req[0].level != MAINT_URGENT)
      bench.fail($sformatf("rank 0 owes %0d and shows %s, expected the urgent REFab",
                     bench.owed_status(0), bench.request_text(maint_bus.req[0])));
    if (bench.drfm_yields != 1) bench.fail($sformatf("%0d DRFM yields, expected 1", bench.drfm_yields));
    if (!maint_bus.act_block[5] || !bench.pending[5])
      bench.fail("bank 5 lost its DRFM block when the DRFM gave way");

    bench.release_maint();
    bench.maint_delay_max = 0;
    run(20);
    drain();
    bench.check_posts();
  endtask

  // A reset with phy_init_done low while rank 0 holds a DRFM. The reset clears the pending
  // registers and owes no refresh, so the held DRFM must go with them. Across a reset with
  // phy_init_done high the urgent recovery refresh replaces a held DRFM anyway, so only this
  // kind of reset shows whether the hold itself is reset.
  task automatic test_drfm_reset_cold();
    int unsigned shown_after = 0;
    default_config();
    cfg.sampler_enable = 1'b1;
    cfg.sampler_prob = 16'hFFFF;
    cfg.post_level = 20'hF_FFFF;
    tim.refi = 16'd4000;
    reset_unit(1'b0);
    bench.maint_delay_max = 1_000_000;
    bench.assume_sampled = 1'b1;
    bench.directed.push_back(act_of(0, 5, 300));
    play_directed();
    bench.assume_sampled = 1'b0;
    run(20);
    if (!bench.shown[0] || bench.shown_req[0].cmd != CMD_DRFM || bench.shown_req[0].bank != 5)
      bench.fail($sformatf("rank 0 shows %s before the reset, expected the DRFM of bank 5",
                     bench.request_text(maint_bus.req[0])));

    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    for (int unsigned i = 0; i < 200; i++) begin
      step();
      for (int unsigned r = 0; r < RANKS; r++) shown_after += maint_bus.req[r].level != MAINT_IDLE;
    end
    $display("RESULT drfm_reset_cold: rank 0 showed the DRFM of bank 5 at the reset, %0d requests shown in 200 cycles after it",
             shown_after);
    if (shown_after != 0)
      bench.fail($sformatf("%0d requests shown after a reset with phy_init_done low, none owed or posted",
                     shown_after));
    bench.check_posts();
  endtask

  // Same-bank mode under the guard, where every ACT posts. Each DRFM waits 250 cycles after its
  // post, as if its bank were slow to close, and tREFI2 is 32 cycles, so a DRFM that kept its
  // place would let the owed count pass the limit.
  task automatic test_drfm_yield();
    int unsigned guard = 0;
    default_config();
    tim.refi = 16'd128;
    reset_unit(1'b1);
    bench.maint_delay_max = 0;
    drain_reset_counts();
    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    run(200);
    expect_guard('1, "after the mode change");

    bench.drfm_delay = 250;
    bench.maint_delay_max = 1;
    bench.background_pct = 30;
    run(8000);
    $display("RESULT drfm_yield: %0d ACT, %0d guard posts, %0d DRFM, %0d yields, most owed %0d and %0d, limit %0d",
             bench.acts, bench.guard_posts, bench.drfm_issued, bench.drfm_yields,
             bench.max_owed_seen[0], bench.max_owed_seen[1], bench.limit_of_postpone());
    if (bench.drfm_yields == 0) bench.fail("no DRFM gave way, so the stimulus missed its purpose");
    if (bench.drfm_issued < 10) bench.fail("too few DRFMs issued");

    bench.drfm_delay = 0;
    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  // Same-bank mode closes the next bank set to ACTs while one refresh is owed, and the whole rank
  // while two or more are owed. Refreshes issue only once urgent here, so the count climbs.
  task automatic test_refresh_same_bank_block();
    int unsigned guard = 0;
    int unsigned seen_one = 0;
    int unsigned seen_more = 0;
    int unsigned acts_at_one = 0;
    default_config();
    cfg.post_level = 20'hF_FFFF;
    tim.refi = 16'd800;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");

    bench.lazy_refresh = 1'b1;
    bench.background_pct = 40;
    for (int unsigned i = 0; i < 8000; i++) begin
      int unsigned owed;
      int unsigned blocked = 0;
      int unsigned acts_before = bench.acts;
      step();
      owed = bench.owed_status(0);
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) blocked += maint_bus.act_block[k];
      if (owed == 1) begin
        seen_one++;
        acts_at_one += bench.acts - acts_before;
      end
      if (owed > 1) begin
        seen_more++;
        if (blocked != BANKS_PER_RANK)
          bench.fail($sformatf("rank 0 owes %0d, but only %0d of its banks are closed to ACTs", owed,
                         blocked));
      end
    end
    $display("RESULT refresh_same_bank_block: %0d cycles at one owed (%0d ACT), %0d at two or more, most owed %0d",
             seen_one, acts_at_one, seen_more, bench.max_owed_seen[0]);
    if (seen_one == 0 || seen_more == 0 || acts_at_one == 0)
      bench.fail("the owed count did not pass through one and two with ACTs, so the stimulus missed its purpose");

    bench.lazy_refresh = 1'b0;
    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  // Same-bank mode at POSTPONE 0, where one owed refresh is the limit. Every set of the rank must
  // close from that first owed refresh, and the count must never pass one while the REFsb issue
  // a few cycles after they are shown.
  task automatic test_refresh_same_bank_limit_one();
    int unsigned guard = 0;
    int unsigned seen_one = 0;
    int unsigned rounds = 0;
    int unsigned acts_at_zero = 0;
    default_config();
    cfg.post_level = 20'hF_FFFF;
    cfg.ref_postpone = 4'd0;
    tim.refi = 16'd400;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");

    bench.maint_delay_max = 4;
    bench.background_pct = 40;
    for (int unsigned i = 0; i < 8000; i++) begin
      int unsigned owed;
      int unsigned blocked = 0;
      int unsigned acts_before = bench.acts;
      int unsigned refsb_before = bench.refsb_count[0][SETS-1];
      step();
      // Count and block of the same edge, not the status the bench sampled before it
      owed = cfg_bus.refresh_st.owed_r0;
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) blocked += maint_bus.act_block[k];
      if (owed == 0) acts_at_zero += bench.acts - acts_before;
      if (bench.refsb_count[0][SETS-1] != refsb_before) rounds++;
      if (owed != 0) begin
        seen_one++;
        if (blocked != BANKS_PER_RANK)
          bench.fail($sformatf("rank 0 owes %0d at POSTPONE 0, but only %0d of its banks are closed to ACTs",
                         owed, blocked));
      end
    end
    $display("RESULT refresh_same_bank_limit_one: %0d cycles with a refresh owed, %0d REFsb rounds, %0d ACT while none was owed, most owed %0d",
             seen_one, rounds, acts_at_zero, bench.max_owed_seen[0]);
    if (seen_one == 0 || rounds < 10 || acts_at_zero == 0)
      bench.fail("too few refresh rounds or ACTs, so the stimulus missed its purpose");
    if (bench.max_owed_seen[0] > 1)
      bench.fail($sformatf("rank 0 owed %0d at POSTPONE 0", bench.max_owed_seen[0]));

    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  // Recovery in same-bank mode. At POSTPONE 15 the reset count is urgent for one REFab only, the
  // recovery RFMs then go first, and the rank takes same-bank mode while it owes 15. Every bank
  // of the rank must stay closed to ACTs until the count first reaches zero.
  task automatic test_refresh_recovery_same_bank();
    int unsigned guard = 0;
    int unsigned owed_at_mode = 0;
    int unsigned open_cycles = 0;
    int unsigned refsb_before = 0;
    int unsigned paid;
    default_config();
    cfg.ref_postpone = 4'd15;
    cfg.rfm_enable = 1'b1;
    tim.refi = 16'd800;
    reset_unit(1'b1);
    bench.maint_delay_max = 2;
    cfg.ref_same_bank = 1'b1;
    bench.background_pct = 40;
    run(2);
    // STATUS lags the count by one cycle, so each block is judged against the next status
    while (bench.owed_status(0) != 0 && guard < 100_000) begin
      int unsigned blocked = 0;
      for (int unsigned k = 0; k < BANKS_PER_RANK; k++) blocked += maint_bus.act_block[k];
      step();
      guard++;
      if (owed_at_mode == 0 && bench.rank_same_bank[0]) owed_at_mode = bench.owed_status(0);
      if (bench.owed_status(0) != 0 && blocked != BANKS_PER_RANK) open_cycles++;
    end
    for (int unsigned s = 0; s < SETS; s++) refsb_before += bench.refsb_count[0][s];
    paid = bench.refreshes_paid(0);
    $display("RESULT refresh_recovery_same_bank: same-bank mode taken at %0d owed, %0d REFsb and %0d refreshes paid in recovery, %0d cycles with a bank open",
             owed_at_mode, refsb_before, paid, open_cycles);
    if (guard == 100_000) bench.fail("rank 0 never paid its recovery refreshes");
    if (owed_at_mode < 2 || refsb_before == 0)
      bench.fail("rank 0 did not take same-bank mode with refreshes owed, so the stimulus missed its purpose");
    if (open_cycles != 0)
      bench.fail($sformatf("rank 0 had a bank open to ACTs in %0d cycles of its recovery", open_cycles));
    if (paid < OWED_RESET) bench.fail($sformatf("rank 0 left recovery after %0d refreshes", paid));

    run(4000);
    if (bench.acts == 0) bench.fail("no ACT after the recovery");
    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  // A lower POSTPONE with refreshes owed above the new limit. They turn urgent at once, and the
  // limit holds again once they are paid.
  task automatic test_postpone_lowered();
    int unsigned guard = 0;
    default_config();
    tim.refi = 16'd400;
    reset_unit(1'b0);
    bench.maint_delay_max = 1_000_000;
    bench.lazy_refresh = 1'b1;
    bench.background_pct = 30;
    while (bench.owed_status(0) < bench.limit_of_postpone() && guard < 10_000) begin
      step();
      guard++;
    end
    if (bench.owed_status(0) != bench.limit_of_postpone())
      bench.fail($sformatf("rank 0 owes %0d, the climb to the limit failed", bench.owed_status(0)));
    cfg.ref_postpone = 4'd0;
    step();
    $display("RESULT postpone_lowered: rank 0 owes %0d at limit %0d and shows %s", bench.owed_status(0),
             bench.limit_of_postpone(), bench.request_text(maint_bus.req[0]));
    if (maint_bus.req[0].cmd != CMD_REFAB || maint_bus.req[0].level != MAINT_URGENT)
      bench.fail("the refreshes above the new limit are not urgent");

    // Hold the refresh over a tick, so the count rises while it is above the new limit
    guard = 0;
    while (bench.owed_status(0) <= 5 && guard < 1000) begin
      step();
      guard++;
    end
    if (bench.owed_status(0) <= 5) bench.fail("no tick came while the refresh was held");
    bench.maint_delay_max = 0;
    bench.release_maint();

    guard = 0;
    while (bench.owed_status(0) > bench.limit_of_postpone() && guard < 10_000) begin
      step();
      guard++;
    end
    if (!bench.recovered[0]) bench.fail("rank 0 never came down to the new limit");
    bench.max_owed_seen[0] = 0;
    run(6000);
    $display("RESULT postpone_lowered: at most %0d owed after the count came down, limit %0d",
             bench.max_owed_seen[0], bench.limit_of_postpone());
    bench.lazy_refresh = 1'b0;
    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  function automatic void expect_rfm(int unsigned set, maint_level_e level, string what);
    if (!bench.shown[0] || bench.shown_req[0].cmd != CMD_RFM || bench.shown_req[0].bank[BA_W-1:0] != set
        || maint_bus.req[0].level != level)
      bench.fail($sformatf("%s: rank 0 shows %s, expected RFM of set %0d at level %0d", what,
                     bench.request_text(maint_bus.req[0]), set, level));
  endfunction

  // RAA counters and RFM: set choice, tie rule, levels and the block at RAAMMT. A shown RFM
  // blocks the banks of its set, so the other sets' counters are raised while it is held.
  task automatic test_raa();
    int unsigned guard = 0;
    bit busy = 1'b1;
    default_config();
    cfg.rfm_enable = 1'b1;
    cfg.drfm_enable = 1'b0;
    cfg.raaimt = 8'd8;
    cfg.raammt = 10'd20;
    tim.refi = 16'd8000;
    reset_unit();
    drain_reset_counts();
    run(40);

    // Set 0 reaches RAAIMT first, then sets 1 and 2 tie above it
    bench.maint_delay_max = 1_000_000;
    for (int unsigned i = 0; i < 8; i++) bench.directed.push_back(act_of(0, 0, i));
    play_directed();
    run(6);
    expect_rfm(0, MAINT_PENDING, "first bank at RAAIMT");
    for (int unsigned i = 0; i < 9; i++) begin
      bench.directed.push_back(act_of(0, 6, 100 + i));
      bench.directed.push_back(act_of(0, 1, 200 + i));
    end
    play_directed();
    run(6);
    expect_rfm(0, MAINT_PENDING, "held while other sets pass RAAIMT");
    bench.release_maint();
    run(8);
    expect_rfm(1, MAINT_PENDING, "tie between sets 1 and 2");
    bench.release_maint();
    run(8);
    expect_rfm(2, MAINT_PENDING, "largest counter");

    // Bank 3 reaches RAAMMT while the RFM of set 2 is held, is blocked, and its RFM is urgent next
    for (int unsigned i = 0; i < 20; i++) bench.directed.push_back(act_of(0, 3, 300 + i));
    play_directed();
    run(6);
    if (!maint_bus.act_block[3]) bench.fail("bank 3 at RAAMMT is not blocked");
    expect_rfm(2, MAINT_PENDING, "held while bank 3 of set 3 reaches RAAMMT");
    bench.release_maint();
    run(8);
    expect_rfm(3, MAINT_URGENT, "bank at RAAMMT");
    bench.release_maint();
    bench.maint_delay_max = 0;
    run(10);
    if (maint_bus.act_block[3] && bench.owed_status(0) == 0 && !bench.request_covers(maint_bus.req[0], 3))
      bench.fail($sformatf("bank 3 at RAA %0d stays blocked below RAAMMT", bench.raa[3]));

    // Random ACTs with RFM on, every request checked as it shows
    bench.background_pct = 90;
    run(20_000);
    bench.background_pct = 0;
    drain();
    $display("RESULT raa: %0d ACT, %0d RFM", bench.acts, cfg_bus.refresh_st.rfm_count);
    if (cfg_bus.refresh_st.rfm_count == 0) bench.fail("no RFM in the run");

    // Every RFM paid before RFM_ENABLE clears, so no shown request is withdrawn
    while (busy && guard < 5000) begin
      busy = 1'b0;
      for (int unsigned r = 0; r < RANKS; r++) begin
        bit due;
        bit urgent;
        void'(bench.rfm_set(r, due, urgent));
        busy |= due || (maint_bus.req[r].level != MAINT_IDLE && maint_bus.req[r].cmd == CMD_RFM);
      end
      step();
      guard++;
    end
    if (busy) bench.fail("RFMs still due 5000 cycles after the ACTs stopped");

    // RFM_ENABLE clear: no RFM and no block, whatever the counters
    cfg.rfm_enable = 1'b0;
    run(4);
    for (int unsigned i = 0; i < 40; i++) bench.directed.push_back(act_of(1, 9, 500 + i));
    play_directed();
    run(6);
    for (int unsigned r = 0; r < RANKS; r++)
      if (maint_bus.req[r].cmd == CMD_RFM && maint_bus.req[r].level != MAINT_IDLE)
        bench.fail("RFM requested with RFM_ENABLE clear");
    if (maint_bus.act_block[BANKS_PER_RANK+9] && bench.owed_status(1) == 0)
      bench.fail("bank 9 of rank 1 blocked with RFM_ENABLE clear");
  endtask

  // Waits for the next refresh to fall due and be paid, so that a test has most of a tREFI
  // before a refresh blocks its rank again
  task automatic wait_after_tick();
    int unsigned guard = 0;
    bench.maint_delay_max = 0;
    bench.release_maint();
    while (bench.owed_status(0) == 0 && guard < 100_000) begin
      step();
      guard++;
    end
    while ((bench.owed_status(0) != 0 || bench.owed_status(1) != 0) && guard < 100_000) begin
      step();
      guard++;
    end
    if (guard == 100_000) bench.fail("no refresh fell due and was paid in 100000 cycles");
  endtask

  // A held RFM is shown urgent once the rank's refresh turns urgent behind it
  task automatic test_rfm_behind_refresh();
    int unsigned guard = 0;
    default_config();
    cfg.rfm_enable = 1'b1;
    cfg.drfm_enable = 1'b0;
    cfg.raaimt = 8'd8;
    cfg.raammt = 10'd20;
    tim.refi = 16'd400;
    reset_unit();
    drain_reset_counts();
    wait_after_tick();

    bench.maint_delay_max = 1_000_000;
    for (int unsigned i = 0; i < 8; i++) bench.directed.push_back(act_of(0, 2, 700 + i));
    play_directed();
    run(6);
    expect_rfm(2, MAINT_PENDING, "bank 2 at RAAIMT");
    while (bench.owed_status(0) < bench.limit_of_postpone() && guard < 2000) begin
      step();
      guard++;
    end
    run(4);
    $display("RESULT rfm_behind_refresh: rank 0 owes %0d of %0d and shows %s", bench.owed_status(0),
             bench.limit_of_postpone(), bench.request_text(maint_bus.req[0]));
    if (bench.owed_status(0) != bench.limit_of_postpone())
      bench.fail("the refresh never turned urgent behind the held RFM");
    expect_rfm(2, MAINT_URGENT, "held while the refresh is urgent");

    bench.release_maint();
    bench.maint_delay_max = 0;
    run(40);
    drain();
  endtask

  // Sampler: every post must match the specification's LFSRs at one fixed offset between the
  // bench's cycle and the DUT's, before and after a zero seed. The table never posts here.
  task automatic test_sampler();
    int split;
    int offset_before;
    int offset_after;
    int unsigned wrong_before;
    int unsigned wrong_after;
    int unsigned sampled = 0;
    default_config();
    cfg.sampler_enable = 1'b1;
    cfg.sampler_prob = 16'd16384;
    cfg.post_level = 20'hF_FFFF;
    tim.refi = 16'hFFFF;
    reset_unit(1'b0);
    bench.trust_dut_posts = 1'b1;
    bench.check_choice = 1'b0;
    bench.spacing = 16;
    bench.maint_delay_max = 0;
    bench.background_pct = 100;
    run(3000);

    if (cfg_bus.refresh_st.seed_a_zero || cfg_bus.refresh_st.seed_b_zero)
      bench.fail("a seed zero bit is set after reset");
    bench.seed_load_cycle[0].push_back(now);
    bench.seed_load_value[0].push_back(SEED_A_RESET);
    cfg.seed_a = '0;
    pulse.seed_a_load = 1'b1;
    split = bench.act_cycle.size();
    step();
    run(3);
    if (!cfg_bus.refresh_st.seed_a_zero || cfg_bus.refresh_st.seed_b_zero)
      bench.fail($sformatf("zero SEED_A: SEED_A_ZERO %0d, SEED_B_ZERO %0d",
                     cfg_bus.refresh_st.seed_a_zero, cfg_bus.refresh_st.seed_b_zero));
    run(3000);
    bench.background_pct = 0;
    drain();

    foreach (bench.act_sampled[i]) sampled += bench.act_sampled[i];
    offset_before = bench.sampler_offset(0, split, wrong_before);
    offset_after = bench.sampler_offset(split + 2, bench.act_cycle.size(), wrong_after);
    $display(
        "RESULT sampler: %0d ACT, %0d sampled at PROB %0d; before the zero seed %0d mismatches at offset %0d, after it %0d at offset %0d",
        bench.act_cycle.size(), sampled, cfg.sampler_prob, wrong_before, offset_before, wrong_after,
        offset_after);
    if (bench.act_cycle.size() < 500) bench.fail("too few ACTs to judge the sampler");
    if (wrong_before != 0 || wrong_after != 0)
      bench.fail($sformatf("sampled ACTs differ from the LFSRs: %0d and %0d mismatches", wrong_before,
                     wrong_after));

    // The LFSRs hold their reset values in the first cycle after reset, the bench's reset_end
    if (offset_before != 0)
      bench.fail($sformatf("the draws after reset match the LFSRs at an offset of %0d cycles, not 0",
                     offset_before));

    // A non-zero seed clears the bit
    cfg.seed_a = 32'h1357_9BDF;
    pulse.seed_a_load = 1'b1;
    step();
    run(3);
    if (cfg_bus.refresh_st.seed_a_zero) bench.fail("SEED_A_ZERO stays set after a non-zero seed");

    // A reset clears the zero-seed bits
    cfg.seed_b = '0;
    pulse.seed_b_load = 1'b1;
    step();
    run(3);
    if (!cfg_bus.refresh_st.seed_b_zero || cfg_bus.refresh_st.seed_a_zero)
      bench.fail($sformatf("zero SEED_B: SEED_A_ZERO %0d, SEED_B_ZERO %0d",
                     cfg_bus.refresh_st.seed_a_zero, cfg_bus.refresh_st.seed_b_zero));
    reset_unit(1'b0);
    run(3);
    if (cfg_bus.refresh_st.seed_a_zero || cfg_bus.refresh_st.seed_b_zero)
      bench.fail($sformatf("after a reset: SEED_A_ZERO %0d, SEED_B_ZERO %0d",
                     cfg_bus.refresh_st.seed_a_zero, cfg_bus.refresh_st.seed_b_zero));
  endtask

  // A new WINDOW_LOG2 takes effect in the DUT in the cycle it is driven, so the reference
  // restarts its windows before that cycle's command
  task automatic set_window(logic [3:0] log2);
    cfg.frt_window_log2 = log2;
    bench.cfg = cfg;
    bench.now = now;
    bench.window_change();
  endtask

  function automatic void expect_guard(logic [RANKS-1:0] expected, string what);
    if (cfg_bus.refresh_st.guard != expected)
      bench.fail($sformatf("%s: STATUS.GUARD reads %b, expected %b", what, cfg_bus.refresh_st.guard,
                     expected));
  endfunction

  function automatic void expect_no_saturation(string what);
    if (cfg_bus.refresh_st.frt_sat || cfg_bus.refresh_st.frt_sat_count != 0)
      bench.fail($sformatf("%s: saturation status %0d, count %0d, but guard posts are not saturation posts",
                     what, cfg_bus.refresh_st.frt_sat, cfg_bus.refresh_st.frt_sat_count));
  endfunction

  // Hammer guard after a reset with the DRAM initialized: every ACT posts until every bank set
  // has taken a row period of refreshes, and afterwards ACTs below the post level do not
  task automatic test_guard_reset();
    int unsigned posts_before;
    int unsigned guard = 0;
    default_config();
    tim.refi = 16'd64;
    reset_unit(1'b1);
    bench.maint_delay_max = 0;
    run(2);
    expect_guard('1, "after a reset with phy_init_done high");
    drain_reset_counts();

    bench.maint_delay_max = 3;
    bench.background_pct = 30;
    run(3000);
    $display("RESULT guard_reset: %0d ACT under the guard, %0d posts (%0d guard posts)", bench.acts,
             bench.posts, bench.guard_posts);
    if (bench.acts < 200) bench.fail("too few ACTs under the guard");
    if (bench.guard_posts != bench.acts)
      bench.fail($sformatf("%0d of %0d ACTs under the guard posted", bench.guard_posts, bench.acts));
    expect_no_saturation("under the guard");

    while ((bench.guard_on[0] || bench.guard_on[1]) && guard < 1_000_000) begin
      step();
      guard++;
    end
    run(8);
    expect_guard('0, "after a row period of refreshes");
    $display("RESULT guard_reset: guard ended after %0d refreshes of bank 0, %0d ACT, %0d guard posts",
             bench.bank_refreshes[0], bench.acts, bench.guard_posts);
    if (bench.guard_ends != RANKS) bench.fail($sformatf("%0d guards ended, expected %0d", bench.guard_ends, RANKS));

    posts_before = bench.posts;
    run(3000);
    bench.background_pct = 0;
    drain();
    if (bench.posts != posts_before)
      bench.fail($sformatf("%0d posts after the guard ended, at POST_LEVEL %0d", bench.posts - posts_before,
                     cfg.post_level));
    expect_no_saturation("after the guard");
    bench.check_posts();
  endtask

  // No guard after a reset with phy_init_done low, nor at a mode or window change before the
  // first ACT. A window change after traffic starts it.
  task automatic test_guard_power_up();
    int unsigned guard = 0;
    default_config();
    tim.refi = 16'd400;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    run(4);
    expect_guard('0, "after a reset with phy_init_done low");
    if (bench.owed_status(0) != 0 || bench.owed_status(1) != 0)
      bench.fail($sformatf("STATUS.OWED reads %0d and %0d after a reset with phy_init_done low",
                     bench.owed_status(0), bench.owed_status(1)));

    set_window(4'd8);
    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    run(4);
    expect_guard('0, "mode and window changed before the first ACT");

    bench.maint_delay_max = 2;
    bench.background_pct = 30;
    run(2000);
    if (bench.posts != 0) bench.fail($sformatf("%0d posts without a guard below the post level", bench.posts));

    set_window(4'd7);
    run(2000);
    expect_guard('1, "window changed after ACTs");
    $display("RESULT guard_power_up: %0d guard starts, %0d ACT, %0d guard posts", bench.guard_starts,
             bench.acts, bench.guard_posts);
    if (bench.guard_posts == 0) bench.fail("no guard post after the window change");
    bench.background_pct = 0;
    drain();
    expect_no_saturation("under the guard");
    bench.check_posts();
  endtask

  // A mode change after traffic starts the guard in both ranks
  task automatic test_guard_mode_change();
    int unsigned guard = 0;
    int unsigned posts_before;
    default_config();
    tim.refi = 16'd400;
    reset_unit(1'b0);
    bench.maint_delay_max = 2;
    bench.background_pct = 30;
    run(2000);
    if (bench.posts != 0) bench.fail($sformatf("%0d posts without a guard below the post level", bench.posts));
    expect_guard('0, "traffic after a reset with phy_init_done low");

    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    posts_before = bench.posts;
    run(3000);
    expect_guard('1, "mode changed after ACTs");
    $display("RESULT guard_mode_change: %0d guard starts, %0d guard posts after the change",
             bench.guard_starts, bench.posts - posts_before);
    if (bench.guard_starts != RANKS) bench.fail($sformatf("%0d guard starts, expected %0d", bench.guard_starts, RANKS));
    if (bench.guard_posts == 0) bench.fail("no guard post after the mode change");
    bench.background_pct = 0;
    drain();
    expect_no_saturation("under the guard");
    bench.check_posts();
  endtask

  // Owed counts and blocks of both ranks in the cycle that step() has just entered
  function automatic int unsigned owed_now(int unsigned r);
    return (r == 0) ? cfg_bus.refresh_st.owed_r0 : cfg_bus.refresh_st.owed_r1;
  endfunction

  function automatic int unsigned banks_blocked(int unsigned r);
    int unsigned count = 0;
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) count += maint_bus.act_block[r*BANKS_PER_RANK+k];
    return count;
  endfunction

  function automatic int unsigned posts_pending(int unsigned r);
    int unsigned count = 0;
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) count += bench.pending[r*BANKS_PER_RANK+k];
    return count;
  endfunction

  function automatic bit shows_refresh(int unsigned r);
    return maint_bus.req[r].level != MAINT_IDLE &&
        (maint_bus.req[r].cmd == CMD_REFAB || maint_bus.req[r].cmd == CMD_REFSB);
  endfunction

  // REF_ENABLE cleared with refreshes owed, under the hammer guard of a reset with the DRAM
  // initialized, so every ACT posts a DRFM. Each rank must pay what it owed at the clear ahead
  // of the DRFMs with all of its banks closed, owe no more while the bit is clear, show no
  // refresh once it owes nothing, and take up the count again after the set. In same-bank mode
  // the clear comes while rank 0 owes one refresh in the middle of a round, where only one set
  // would be closed with REF_ENABLE set.
  task automatic test_ref_enable_drain(bit same_bank);
    int unsigned guard = 0;
    int unsigned owed_first[RANKS];
    int unsigned paid_before[RANKS];
    longint      paid_after[RANKS];
    int unsigned open_cycles = 0;
    int unsigned quiet_refreshes = 0;
    int unsigned posts_at_clear = 0;
    int unsigned drfm_before;
    longint      cleared;
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b1);
    bench.maint_delay_max = 0;
    run(2);
    drain_reset_counts();
    if (same_bank) begin
      cfg.ref_same_bank = 1'b1;
      while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
        step();
        guard++;
      end
      if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    end

    // Owed refreshes and pending DRFMs before the clear
    bench.background_pct = 30;
    bench.maint_delay_max = 40;
    guard = 0;
    while (!(posts_pending(0) != 0 &&
             (same_bank ? owed_now(0) == 1 && bench.refsb_next[0] == 2 : owed_now(0) >= 2))
           && guard < 50_000) begin
      step();
      guard++;
    end
    if (guard == 50_000) bench.fail("rank 0 never reached the owed count wanted for the clear");
    posts_at_clear = posts_pending(0);

    cfg.ref_enable = 1'b0;
    bench.lazy_refresh = 1'b0;
    bench.maint_delay_max = 2;
    drfm_before = bench.drfm_issued;
    cleared = now;
    step();
    for (int unsigned r = 0; r < RANKS; r++) begin
      owed_first[r] = owed_now(r);
      paid_before[r] = bench.refreshes_paid(r);
      paid_after[r] = -1;
    end
    for (int unsigned i = 0; i < 3000; i++) begin
      int unsigned owed_last[RANKS];
      for (int unsigned r = 0; r < RANKS; r++) owed_last[r] = owed_now(r);
      step();
      for (int unsigned r = 0; r < RANKS; r++) begin
        if (owed_now(r) > owed_last[r])
          bench.fail($sformatf("rank %0d went from %0d to %0d owed with REF_ENABLE clear", r,
                               owed_last[r], owed_now(r)));
        if (owed_now(r) != 0 && banks_blocked(r) != BANKS_PER_RANK) open_cycles++;
        if (owed_now(r) == 0 && paid_after[r] < 0) paid_after[r] = now;
        if (owed_now(r) == 0 && paid_after[r] >= 0 && now > paid_after[r] + 1 && shows_refresh(r))
          quiet_refreshes++;
      end
    end
    $display("RESULT %s: owed %0d and %0d at the clear, %0d posts of rank 0 pending, paid %0d and %0d cycles after it, %0d DRFM meanwhile, %0d cycles with a bank open, %0d refresh requests once paid",
             test_name, owed_first[0], owed_first[1], posts_at_clear,
             paid_after[0] - cleared, paid_after[1] - cleared, bench.drfm_issued - drfm_before,
             open_cycles, quiet_refreshes);
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (paid_after[r] < 0) bench.fail($sformatf("rank %0d never paid what it owed at the clear", r));
      if (bench.refreshes_paid(r) - paid_before[r] != owed_first[r])
        bench.fail($sformatf("rank %0d paid %0d refreshes with REF_ENABLE clear, it owed %0d", r,
                             bench.refreshes_paid(r) - paid_before[r], owed_first[r]));
    end
    if (open_cycles != 0)
      bench.fail($sformatf("%0d cycles with a bank open to ACTs while its rank paid with REF_ENABLE clear",
                           open_cycles));
    if (quiet_refreshes != 0)
      bench.fail($sformatf("%0d cycles with a refresh shown after the rank had paid", quiet_refreshes));
    if (owed_first[0] == 0 || posts_at_clear == 0)
      bench.fail("no refresh owed or no DRFM pending at the clear, so the stimulus missed its purpose");

    // The count goes on from the set
    cfg.ref_enable = 1'b1;
    bench.lazy_refresh = 1'b1;
    run(4000);
    if (bench.max_owed_seen[0] < 2) bench.fail("no refresh owed after the set");
    bench.lazy_refresh = 1'b0;
    bench.background_pct = 0;
    drain();
  endtask

  // The timer stands still while REF_ENABLE is clear. A clear 60 cycles after a refresh fell due
  // and a set 700 cycles later put the next due 700 cycles later than the interval of 200 cycles
  // (tREFI 800 nCK), and the one after that a plain interval later.
  task automatic test_ref_enable_timer();
    longint rise[$];
    longint clear_at = 0;
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    while (rise.size() < 5 && now - reset_end < 20_000) begin
      int unsigned owed_last = owed_now(0);
      if (rise.size() == 2 && clear_at == 0 && now == rise[1] + 60) begin
        cfg.ref_enable = 1'b0;
        clear_at = now;
      end
      if (clear_at != 0 && now == clear_at + 700) cfg.ref_enable = 1'b1;
      step();
      if (owed_now(0) > owed_last) begin
        if (!cfg.ref_enable) bench.fail("a refresh fell due with REF_ENABLE clear");
        rise.push_back(now);
      end
    end
    if (rise.size() < 5) bench.fail("fewer than five refreshes fell due");
    else begin
      $display("RESULT ref_enable_timer: dues %0d, %0d, %0d, %0d, %0d cycles after reset, REF_ENABLE clear in cycles %0d to %0d",
               rise[0] - reset_end, rise[1] - reset_end, rise[2] - reset_end, rise[3] - reset_end,
               rise[4] - reset_end, clear_at - reset_end, clear_at + 699 - reset_end);
      if (rise[1] - rise[0] != 200) bench.fail("interval before the clear is not 200 cycles");
      if (rise[2] - rise[1] != 900)
        bench.fail($sformatf("due %0d cycles after the last one across the clear, expected 900",
                             rise[2] - rise[1]));
      if (rise[3] - rise[2] != 200 || rise[4] - rise[3] != 200)
        bench.fail("intervals after the set are not 200 cycles");
    end
  endtask

  // Mode take with REF_ENABLE clear. Both ranks run in same-bank mode, and one CTRL write clears
  // REF_ENABLE and REF_SAME_BANK while rank 0 owes a refresh in the middle of a round. Each rank
  // must finish its round in same-bank mode and take all-bank mode two cycles after the command
  // that brings its count to 0, or in the cycle after the write takes effect if it owes nothing.
  // A second write sets REF_SAME_BANK again while REF_ENABLE is still clear, and every rank must
  // take it in the cycle after.
  task automatic test_ref_enable_take();
    int unsigned guard = 0;
    longint written;
    longint last_refresh[RANKS];
    longint take_at[RANKS];
    int unsigned set_at_clear;
    int unsigned owed_at_clear;
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    cfg.ref_same_bank = 1'b1;
    while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard == 5000) bench.fail("the ranks never took same-bank mode");

    bench.background_pct = 30;
    bench.maint_delay_max = 40;
    guard = 0;
    while (!(owed_now(0) != 0 && bench.refsb_next[0] != 0) && guard < 50_000) begin
      step();
      guard++;
    end
    if (guard == 50_000) bench.fail("rank 0 never owed a refresh in the middle of a round");
    set_at_clear = bench.refsb_next[0];
    owed_at_clear = owed_now(0);

    cfg.ref_enable = 1'b0;
    cfg.ref_same_bank = 1'b0;
    bench.maint_delay_max = 2;
    written = now;
    foreach (last_refresh[r]) begin
      last_refresh[r] = -1;
      take_at[r] = -1;
    end
    for (int unsigned i = 0; i < 2000 && (take_at[0] < 0 || take_at[1] < 0); i++) begin
      issue_t c;
      step();
      c = issue_bus.slot[0];
      for (int unsigned r = 0; r < RANKS; r++) begin
        if (c.valid && int'(c.rank) == int'(r) && (c.cmd == CMD_REFAB || c.cmd == CMD_REFSB)) begin
          if (take_at[r] >= 0 || c.cmd != CMD_REFSB)
            bench.fail($sformatf("rank %0d issued %s in cycle %0d, after its take", r, c.cmd.name(),
                                 now - 1));
          last_refresh[r] = now - 1;
        end
        if (take_at[r] < 0 && !cfg_bus.ref_mode[r]) begin
          longint expected = written + 1;
          if (last_refresh[r] + 2 > expected) expected = last_refresh[r] + 2;
          take_at[r] = now;
          if (now != expected)
            bench.fail($sformatf("rank %0d took all-bank mode in cycle %0d, expected %0d (write in effect from %0d, last refresh command %0d)",
                                 r, now, expected, written, last_refresh[r]));
          if (owed_now(r) != 0)
            bench.fail($sformatf("rank %0d took all-bank mode owing %0d", r, owed_now(r)));
          bench.take_mode(r);
        end
      end
    end
    $display("RESULT ref_enable_take: clear at owed %0d with set %0d next, takes %0d and %0d cycles after the write, last refresh commands %0d and %0d",
             owed_at_clear, set_at_clear, take_at[0] - written, take_at[1] - written,
             last_refresh[0] - written, last_refresh[1] - written);
    foreach (take_at[r])
      if (take_at[r] < 0) bench.fail($sformatf("rank %0d never took all-bank mode", r));
    if (last_refresh[0] < 0) bench.fail("rank 0 issued no REFsb after the clear, so the stimulus missed its purpose");

    // Back to same-bank mode with REF_ENABLE still clear
    run(50);
    cfg.ref_same_bank = 1'b1;
    written = now;
    step();
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (cfg_bus.ref_mode[r] != 1'b1)
        bench.fail($sformatf("rank %0d did not take same-bank mode in the cycle after the write", r));
      else bench.take_mode(r);
    end

    // Refresh resumes in same-bank mode
    cfg.ref_enable = 1'b1;
    run(3000);
    if (bench.refsb_count[0][SETS-1] == 0) bench.fail("no REFsb round after the set");
    bench.background_pct = 0;
    drain();
    bench.check_posts();
  endtask

  // Timing commit in the refresh drain. While COMMIT reads 1 the bench presents a shown request
  // only once it is urgent, sends no ACT, and swaps after three cycles in a row with nothing
  // issued and no urgent request shown. A drain refresh below the limit must stay shown and
  // unpaid through the commit without holding it up, no RFM or DRFM may be shown anew, and the
  // drain must go on after the swap. With urgent set, both ranks are at the limit at the clear
  // and each pays one refresh during the commit.
  task automatic test_ref_enable_commit(bit same_bank, bit urgent);
    int unsigned guard = 0;
    int unsigned owed_at_commit[RANKS];
    int unsigned owed_at_swap[RANKS];
    int unsigned refresh_commands[RANKS];
    int unsigned new_shows = 0;
    int unsigned open_cycles = 0;
    int unsigned quiet = 0;
    bit was_shown[RANKS];
    longint commit_start;
    longint swap_at = -1;
    longint paid_after[RANKS];
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b1);
    bench.maint_delay_max = 0;
    run(2);
    drain_reset_counts();
    if (same_bank) begin
      cfg.ref_same_bank = 1'b1;
      while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
        step();
        guard++;
      end
      if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    end

    // Owed refreshes before the clear
    bench.background_pct = 30;
    bench.maint_delay_max = 40;
    bench.hold_refresh = urgent;
    guard = 0;
    while (!(urgent ? owed_now(0) == bench.limit_of_postpone()
             : same_bank ? owed_now(0) == 1 && bench.refsb_next[0] == 2 : owed_now(0) >= 1)
           && guard < 50_000) begin
      step();
      guard++;
    end
    if (guard == 50_000) bench.fail("rank 0 never reached the owed count wanted for the clear");

    // Clear, and write COMMIT once rank 0 shows its refresh
    cfg.ref_enable = 1'b0;
    bench.hold_refresh = 1'b1;
    bench.maint_delay_max = 2;
    guard = 0;
    step();
    while (!shows_refresh(0) && guard < 200) begin
      step();
      guard++;
    end
    if (guard == 200) bench.fail("rank 0 showed no refresh after the clear");
    bench.background_pct = 0;
    bench.hold_refresh = 1'b0;
    commit_req = 1'b1;
    commit_start = now;
    for (int unsigned r = 0; r < RANKS; r++) begin
      owed_at_commit[r] = owed_now(r);
      refresh_commands[r] = 0;
      was_shown[r] = maint_bus.req[r].level != MAINT_IDLE;
      paid_after[r] = -1;
    end

    // Commit, until three quiet cycles in a row
    for (int unsigned i = 0; i < 2000 && swap_at < 0; i++) begin
      issue_t c;
      bit urgent_shown = 1'b0;
      step();
      c = issue_bus.slot[0];
      for (int unsigned r = 0; r < RANKS; r++) begin
        bit shown_now = maint_bus.req[r].level != MAINT_IDLE;
        if (c.valid && int'(c.rank) == int'(r) && (c.cmd == CMD_REFAB || c.cmd == CMD_REFSB))
          refresh_commands[r]++;
        if (shown_now && !was_shown[r] && maint_bus.req[r].cmd inside {CMD_RFM, CMD_DRFM}) begin
          new_shows++;
          bench.fail($sformatf("rank %0d showed %s anew during the commit", r,
                               bench.request_text(maint_bus.req[r])));
        end
        was_shown[r] = shown_now;
        urgent_shown |= maint_bus.req[r].level == MAINT_URGENT;
      end
      quiet = (c.valid || urgent_shown) ? 0 : quiet + 1;
      if (quiet == 3) begin
        commit_req = 1'b0;
        swap_at = now;
      end
    end
    for (int unsigned r = 0; r < RANKS; r++) owed_at_swap[r] = owed_now(r);
    if (swap_at < 0) begin
      commit_req = 1'b0;
      bench.fail($sformatf("the commit never settled, rank 0 shows %s with %0d owed",
                           bench.request_text(maint_bus.req[0]), owed_now(0)));
    end

    // The drain goes on after the swap
    bench.release_maint();
    for (int unsigned i = 0; i < 3000; i++) begin
      step();
      for (int unsigned r = 0; r < RANKS; r++) begin
        if (owed_now(r) != 0 && banks_blocked(r) != BANKS_PER_RANK) open_cycles++;
        if (owed_now(r) == 0 && paid_after[r] < 0) paid_after[r] = now;
      end
    end
    $display("RESULT %s: owed %0d and %0d at the commit, %0d and %0d at the swap %0d cycles later, %0d and %0d refresh commands during it, paid %0d and %0d cycles after the swap",
             test_name, owed_at_commit[0], owed_at_commit[1], owed_at_swap[0], owed_at_swap[1],
             swap_at - commit_start, refresh_commands[0], refresh_commands[1],
             paid_after[0] - swap_at, paid_after[1] - swap_at);
    for (int unsigned r = 0; r < RANKS; r++) begin
      int unsigned expected = owed_at_commit[r];
      if (owed_at_commit[r] >= bench.limit_of_postpone()) expected = owed_at_commit[r] - 1;
      if (owed_at_swap[r] != expected)
        bench.fail($sformatf("rank %0d owed %0d at the commit and %0d at the swap, expected %0d", r,
                             owed_at_commit[r], owed_at_swap[r], expected));
      if (paid_after[r] < 0) bench.fail($sformatf("rank %0d never paid what it owed after the swap", r));
    end
    if (urgent && owed_at_commit[0] < bench.limit_of_postpone())
      bench.fail("rank 0 was below the limit at the commit, so the stimulus missed its purpose");
    if (!urgent && refresh_commands[0] != 0)
      bench.fail($sformatf("rank 0 issued %0d refresh commands during the commit below the limit",
                           refresh_commands[0]));
    if (open_cycles != 0)
      bench.fail($sformatf("%0d cycles with a bank open to ACTs while its rank paid with REF_ENABLE clear",
                           open_cycles));

    cfg.ref_enable = 1'b1;
    run(2000);
    bench.background_pct = 0;
    drain();
  endtask

  // A refresh that falls due in the last cycle before REF_ENABLE reads 0 is owed from the first
  // cycle at 0 and paid in the drain, with all 32 banks of the rank closed from that cycle in
  // either mode. The bench clears the bit as soon as a rise of rank 0's count is visible, so the
  // due was in the cycle before.
  task automatic test_ref_enable_due_at_clear(bit same_bank);
    int unsigned guard = 0;
    int unsigned owed_last;
    int unsigned paid_before;
    int unsigned blocked_first;
    longint cleared = -1;
    longint paid_at = -1;
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b1);
    bench.maint_delay_max = 0;
    run(2);
    drain_reset_counts();
    if (same_bank) begin
      cfg.ref_same_bank = 1'b1;
      while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
        step();
        guard++;
      end
      if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    end

    // Wait with nothing owed for the next due
    guard = 0;
    while (owed_now(0) != 0 && guard < 5000) begin
      step();
      guard++;
    end
    owed_last = owed_now(0);
    guard = 0;
    while (cleared < 0 && guard < 5000) begin
      step();
      guard++;
      if (owed_now(0) > owed_last) begin
        cfg.ref_enable = 1'b0;
        cleared = now;
        paid_before = bench.refreshes_paid(0);
      end
      owed_last = owed_now(0);
    end
    if (cleared < 0) begin
      bench.fail("no refresh fell due");
      return;
    end
    #1;
    blocked_first = banks_blocked(0);
    if (owed_now(0) != 1) bench.fail($sformatf("rank 0 owes %0d in the first cycle at 0, expected 1",
                                               owed_now(0)));
    if (blocked_first != BANKS_PER_RANK)
      bench.fail($sformatf("%0d banks of rank 0 closed in the first cycle at 0, expected %0d",
                           blocked_first, BANKS_PER_RANK));

    // The drain pays it, and nothing falls due after
    for (int unsigned i = 0; i < 2000; i++) begin
      step();
      if (owed_now(0) != 0 && banks_blocked(0) != BANKS_PER_RANK)
        bench.fail("a bank of rank 0 opened to ACTs before the drain paid");
      if (owed_now(0) == 0 && paid_at < 0) paid_at = now;
      if (paid_at >= 0 && owed_now(0) != 0) bench.fail("rank 0 owes again with REF_ENABLE clear");
    end
    $display("RESULT %s: %0d banks closed in the first cycle at 0, paid %0d cycles after it",
             test_name, blocked_first, paid_at - cleared);
    if (paid_at < 0) bench.fail("rank 0 never paid the refresh due at the clear");
    else if (bench.refreshes_paid(0) != paid_before + 1)
      bench.fail($sformatf("rank 0 paid %0d refreshes in the drain, expected 1",
                           bench.refreshes_paid(0) - paid_before));

    cfg.ref_enable = 1'b1;
    run(1000);
  endtask

  // Mode take in a drain that starts with two owed. One CTRL write clears REF_ENABLE and changes
  // REF_SAME_BANK while each rank owes two refreshes at the start of a round. A rank must pay both
  // in its old mode and take the new one two cycles after the command that brings its count to 0,
  // although it shows no refresh in the cycle after each payment.
  task automatic test_ref_enable_take_owed(bit same_bank);
    int unsigned guard = 0;
    int unsigned owed_at_clear[RANKS];
    longint written;
    longint last_refresh[RANKS];
    longint take_at[RANKS];
    cmd_e old_cmd = same_bank ? CMD_REFSB : CMD_REFAB;
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b0);
    bench.maint_delay_max = 0;
    if (same_bank) begin
      cfg.ref_same_bank = 1'b1;
      while (!(bench.mode_settled(0) && bench.mode_settled(1)) && guard < 5000) begin
        step();
        guard++;
      end
      if (guard == 5000) bench.fail("the ranks never took same-bank mode");
    end

    bench.lazy_refresh = 1'b1;
    guard = 0;
    while (!(owed_now(0) >= 2 && owed_now(1) >= 2 && (!same_bank || bench.refsb_next[0] == 0))
           && guard < 50_000) begin
      step();
      guard++;
    end
    for (int unsigned r = 0; r < RANKS; r++) begin
      owed_at_clear[r] = owed_now(r);
      last_refresh[r] = -1;
      take_at[r] = -1;
    end

    cfg.ref_enable = 1'b0;
    cfg.ref_same_bank = !same_bank;
    bench.lazy_refresh = 1'b0;
    bench.maint_delay_max = 2;
    written = now;
    for (int unsigned i = 0; i < 3000 && (take_at[0] < 0 || take_at[1] < 0); i++) begin
      issue_t c;
      step();
      c = issue_bus.slot[0];
      for (int unsigned r = 0; r < RANKS; r++) begin
        if (c.valid && int'(c.rank) == int'(r) && (c.cmd == CMD_REFAB || c.cmd == CMD_REFSB)) begin
          if (take_at[r] >= 0 || c.cmd != old_cmd)
            bench.fail($sformatf("rank %0d issued %s in cycle %0d, after its take", r, c.cmd.name(),
                                 now - 1));
          last_refresh[r] = now - 1;
        end
        if (take_at[r] < 0 && cfg_bus.ref_mode[r] != same_bank) begin
          take_at[r] = now;
          if (owed_now(r) != 0)
            bench.fail($sformatf("rank %0d took the new mode in cycle %0d owing %0d", r, now,
                                 owed_now(r)));
          else if (now != last_refresh[r] + 2)
            bench.fail($sformatf("rank %0d took the new mode in cycle %0d, its last refresh command was in cycle %0d",
                                 r, now, last_refresh[r]));
          bench.take_mode(r);
        end
      end
    end
    $display("RESULT %s: owed %0d and %0d at the clear, takes %0d and %0d cycles after the write, last refresh commands %0d and %0d",
             test_name, owed_at_clear[0], owed_at_clear[1], take_at[0] - written,
             take_at[1] - written, last_refresh[0] - written, last_refresh[1] - written);
    for (int unsigned r = 0; r < RANKS; r++) begin
      if (owed_at_clear[r] < 2)
        bench.fail($sformatf("rank %0d owed %0d at the clear, so the stimulus missed its purpose", r,
                             owed_at_clear[r]));
      if (take_at[r] < 0) bench.fail($sformatf("rank %0d never took the new mode", r));
    end

    cfg.ref_enable = 1'b1;
    run(3000);
    drain();
  endtask

  // Early close before a take of all-bank mode. REF_SAME_BANK is cleared with REF_ENABLE set
  // while rank 0 owes one refresh in same-bank mode, with each bank set in turn next, so that
  // the per-set block alone would leave three sets open. From the first cycle with the register
  // at 0 until its take, a rank in same-bank mode that owes a refresh must block all 32 banks.
  localparam int unsigned EARLY_CLOSE_TRIALS = 8;

  task automatic test_mode_take_early_close();
    int unsigned guard;
    int unsigned checked[RANKS];
    int unsigned held[RANKS];
    int unsigned open_cycles = 0;
    longint      take_at[RANKS];
    default_config();
    tim.refi = 16'd800;
    reset_unit(1'b0);
    bench.background_pct = 30;
    foreach (checked[r]) begin
      checked[r] = 0;
      held[r] = 0;
    end

    for (int unsigned trial = 0; trial < EARLY_CLOSE_TRIALS; trial++) begin
      longint written;

      // Same-bank mode, then a refresh owed with the trial's set next
      bench.maint_delay_max = 0;
      cfg.ref_same_bank = 1'b1;
      guard = 0;
      while (!(cfg_bus.ref_mode[0] && cfg_bus.ref_mode[1]) && guard < 5000) begin
        step();
        for (int unsigned r = 0; r < RANKS; r++)
          if (cfg_bus.ref_mode[r] && !bench.mode_settled(r)) bench.take_mode(r);
        guard++;
      end
      if (guard == 5000) begin
        bench.fail($sformatf("trial %0d: the ranks never took same-bank mode", trial));
        break;
      end
      bench.maint_delay_max = 40;
      guard = 0;
      while (!(owed_now(0) == 1 && bench.refsb_next[0] == trial % SETS) && guard < 50_000) begin
        step();
        guard++;
      end
      if (guard == 50_000) begin
        bench.fail($sformatf("trial %0d: rank 0 never owed one refresh with set %0d next", trial,
                             trial % SETS));
        break;
      end

      // Clear and check from the first cycle in which the register holds 0
      cfg.ref_same_bank = 1'b0;
      bench.maint_delay_max = 2;
      written = now;
      foreach (take_at[r]) take_at[r] = -1;
      #1;
      for (int unsigned i = 0; i < 3000 && (take_at[0] < 0 || take_at[1] < 0); i++) begin
        for (int unsigned r = 0; r < RANKS; r++) begin
          if (take_at[r] >= 0) continue;
          if (!cfg_bus.ref_mode[r]) begin
            take_at[r] = now;
            bench.take_mode(r);
          end else if (owed_now(r) != 0) begin
            checked[r]++;
            if (now > written) held[r] += (r == 0);
            if (banks_blocked(r) != BANKS_PER_RANK) begin
              open_cycles++;
              bench.fail($sformatf("trial %0d: rank %0d in same-bank mode owes %0d with REF_SAME_BANK 0 in cycle %0d (write in effect from %0d), but %0d of its banks are open",
                                   trial, r, owed_now(r), now, written,
                                   BANKS_PER_RANK - banks_blocked(r)));
            end
          end
        end
        if (take_at[0] < 0 || take_at[1] < 0) step();
      end
      foreach (take_at[r])
        if (take_at[r] < 0)
          bench.fail($sformatf("trial %0d: rank %0d never took all-bank mode", trial, r));
    end

    $display("RESULT %s: %0d trials, cycles checked %0d and %0d, %0d of rank 0 after the first, %0d with a bank open",
             test_name, EARLY_CLOSE_TRIALS, checked[0], checked[1], held[0], open_cycles);
    if (held[0] == 0)
      bench.fail("rank 0 always took all-bank mode in the cycle after the write, so the stimulus missed its purpose");
    bench.background_pct = 0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "refresh";
    bench.name = test_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    bench.rng = 32'h9E37_79B9 ^ seed;
    default_config();
    issue_bus.slot[0] = '0;
    issue_bus.slot[1] = '0;
    case (test_name)
      "refresh": test_refresh(0);
      "refresh_same_bank": test_refresh(1);
      "hammer": test_hammer(0, 0);
      "hammer_same_bank": test_hammer(1, 0);
      "hammer_saturated": test_hammer(0, 1);
      "refresh_behind_drfm": test_refresh_behind_drfm();
      "rfm_behind_refresh": test_rfm_behind_refresh();
      "drfm_yield": test_drfm_yield();
      "drfm_reset_cold": test_drfm_reset_cold();
      "refresh_same_bank_block": test_refresh_same_bank_block();
      "refresh_same_bank_limit_one": test_refresh_same_bank_limit_one();
      "refresh_recovery_same_bank": test_refresh_recovery_same_bank();
      "postpone_lowered": test_postpone_lowered();
      "raa": test_raa();
      "sampler": test_sampler();
      "guard_reset": test_guard_reset();
      "guard_power_up": test_guard_power_up();
      "guard_mode_change": test_guard_mode_change();
      "ref_enable_drain": test_ref_enable_drain(0);
      "ref_enable_drain_same_bank": test_ref_enable_drain(1);
      "ref_enable_timer": test_ref_enable_timer();
      "ref_enable_take": test_ref_enable_take();
      "ref_enable_take_owed": test_ref_enable_take_owed(0);
      "ref_enable_take_owed_same_bank": test_ref_enable_take_owed(1);
      "mode_take_early_close": test_mode_take_early_close();
      "ref_enable_commit": test_ref_enable_commit(0, 0);
      "ref_enable_commit_same_bank": test_ref_enable_commit(1, 0);
      "ref_enable_commit_urgent": test_ref_enable_commit(0, 1);
      "ref_enable_commit_urgent_same_bank": test_ref_enable_commit(1, 1);
      "ref_enable_due_at_clear": test_ref_enable_due_at_clear(0);
      "ref_enable_due_at_clear_same_bank": test_ref_enable_due_at_clear(1);
      default: bench.fail("unknown test");
    endcase
    if (bench.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, bench.errors);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
