// Refresh unit: owed refreshes, RAA counters, DRFM targets and the
// maintenance request of each rank
//
// One interval timer starts when phy_init_done is seen high and adds an owed
// refresh to every rank each tREFI. A refresh is requested whenever one is
// owed and turns urgent at POSTPONE + 1. A reset with the DRAM initialized
// starts the count at 16, the limit at the largest POSTPONE, so refreshes
// hidden by the reset are paid before the first ACT whatever POSTPONE was
// programmed. Clearing REF_ENABLE stops the timer but not the payments, so a
// rank pays what it owes with its whole rank closed and then falls quiet.
// RAA counters raise RFM requests, and the frequent-row table and the sampler
// post DRFMs into per-bank pending registers. After a restart that may have
// lost counts, a rank runs under the hammer guard, where every ACT posts,
// until each of its bank sets has taken a full row period of refreshes. Each rank shows one request at
// a time and holds it until its command appears on the broadcast.
module oxl_refresh
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;
#(
    parameter int unsigned RANKS_P           = RANKS,
    parameter int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    parameter int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP
) (
    input logic                clk,
    input logic                rst_n,
    input logic                phy_init_done,
          oxl_maint_if.refresh maint,
          oxl_issue_if.rx      issue,
          oxl_cfg_if.refresh   cfg
);

  localparam int unsigned SETS = BANKS_PER_GROUP_P;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned OWED_W = 5;
  localparam logic [OWED_W-1:0] OWED_RESET = OWED_W'(16);

  logic [OWED_W-1:0] owed_reset;

  assign owed_reset = phy_init_done ? OWED_RESET : '0;
  localparam int unsigned REFI_W = 18;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned GUARD_W = 15;
  localparam logic [GUARD_W-1:0] PERIOD_NORMAL = GUARD_W'(8192);
  localparam logic [GUARD_W-1:0] PERIOD_SAME_BANK = GUARD_W'(16384);
  localparam int unsigned BANKS_PER_RANK_P = BANK_GROUPS_P * BANKS_PER_GROUP_P;
  localparam int unsigned IDX_W = (BANKS_PER_RANK_P > 1) ? $clog2(BANKS_PER_RANK_P) : 1;
  localparam int unsigned NUM_BANKS = RANKS_P * BANKS_PER_RANK_P;
  localparam int unsigned FLAT_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  typedef enum logic [1:0] {
    SEL_NONE = 2'd0,
    SEL_REF  = 2'd1,
    SEL_RFM  = 2'd2,
    SEL_DRFM = 2'd3
  } sel_e;

  issue_t row_cmd;

  assign row_cmd = issue.slot[0];

  // Interval timer, in nCK left until the next owed refresh. It stands still
  // while REF_ENABLE is clear, so the interval that was running goes on where
  // it stopped once the bit is set again.
  logic              started_q;
  logic [REFI_W-1:0] refi_left_q;
  logic [REFI_W-1:0] refi;
  logic              tick;

  assign refi = REFI_W'(cfg.tim.refi);
  assign tick = started_q && cfg.cfg.ref_enable && refi_left_q <= REFI_W'(NCK_PER_CYCLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      refi_left_q <= '0;
    end else if (!started_q) begin
      started_q   <= phy_init_done;
      refi_left_q <= refi;
    end else if (tick) begin
      // Carry the remainder so the average interval is exact
      refi_left_q <= (refi_left_q + refi > REFI_W'(NCK_PER_CYCLE)) ?
          refi_left_q + refi - REFI_W'(NCK_PER_CYCLE) : '0;
    end else if (cfg.cfg.ref_enable) begin
      refi_left_q <= refi_left_q - REFI_W'(NCK_PER_CYCLE);
    end
  end

  // Refresh commands on the broadcast
  logic [RANKS_P-1:0] refab_seen;
  logic [RANKS_P-1:0] refsb_seen;
  logic [RANKS_P-1:0] rfm_seen;
  logic [RANKS_P-1:0] drfm_seen;
  logic [RANKS_P-1:0] same_bank;

  for (genvar r = 0; r < RANKS_P; r++) begin : g_seen
    assign refab_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_REFAB && 32'(row_cmd.rank) == r;
    assign refsb_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_REFSB && 32'(row_cmd.rank) == r;
    assign rfm_seen[r]   = row_cmd.valid && row_cmd.cmd == CMD_RFM && 32'(row_cmd.rank) == r;
    assign drfm_seen[r]  = row_cmd.valid && row_cmd.cmd == CMD_DRFM && 32'(row_cmd.rank) == r;
  end

  // Sampler
  logic        act_seen;
  logic        sample;
  logic [31:0] gold;
  logic        seed_a_zero;
  logic        seed_b_zero;

  assign act_seen = row_cmd.valid && row_cmd.cmd == CMD_ACT;

  oxl_refresh_sampler u_sampler (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed_a     (cfg.cfg.seed_a),
      .seed_b     (cfg.cfg.seed_b),
      .seed_a_load(cfg.pulse.seed_a_load),
      .seed_b_load(cfg.pulse.seed_b_load),
      .enable     (cfg.cfg.sampler_enable),
      .prob       (cfg.cfg.sampler_prob),
      .act        (act_seen),
      .sample     (sample),
      .gold       (gold),
      .seed_a_zero(seed_a_zero),
      .seed_b_zero(seed_b_zero)
  );

  // Frequent-row table and DRFM pending registers
  logic                             post_valid;
  logic [   FLAT_W-1:0]             post_flat;
  logic [    ROW_W-1:0]             post_row;
  logic                             post_table;
  logic                             post_saturated;
  logic [NUM_BANKS-1:0]             in_flight;
  logic [NUM_BANKS-1:0]             drfm_pending;
  logic [  RANKS_P-1:0]             guard;
  logic [  RANKS_P-1:0]             guard_begin;
  logic [  RANKS_P-1:0]             guard_now;
  logic [  RANKS_P-1:0]             restart;
  logic [  RANKS_P-1:0]             drfm_req_valid;
  logic [  RANKS_P-1:0][BANK_W-1:0] drfm_req_bank;
  logic [  RANKS_P-1:0][ ROW_W-1:0] drfm_req_row;

  oxl_refresh_frt #(
      .RANKS_P          (RANKS_P),
      .BANK_GROUPS_P    (BANK_GROUPS_P),
      .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P)
  ) u_frt (
      .clk              (clk),
      .rst_n            (rst_n),
      .act_valid        (act_seen),
      .act_rank         (row_cmd.rank),
      .act_bank         (row_cmd.bank),
      .act_row          (row_cmd.row),
      .act_sample       (sample),
      .refresh_all      (refab_seen),
      .refresh_set      (refsb_seen),
      .refresh_set_index(SET_W'(row_cmd.bank)),
      .same_bank        (same_bank),
      .window_log2      (cfg.cfg.frt_window_log2),
      .post_level       (cfg.cfg.post_level),
      .drfm_enable      (cfg.cfg.drfm_enable),
      .guard            (guard_now),
      .restart          (restart),
      .post_valid       (post_valid),
      .post_flat        (post_flat),
      .post_row         (post_row),
      .post_table       (post_table),
      .post_saturated   (post_saturated),
      .in_flight        (in_flight)
  );

  oxl_refresh_drfm #(
      .RANKS_P         (RANKS_P),
      .BANKS_PER_RANK_P(BANKS_PER_RANK_P)
  ) u_drfm (
      .clk       (clk),
      .rst_n     (rst_n),
      .post_valid(post_valid),
      .post_flat (post_flat),
      .post_row  (post_row),
      .drfm_valid(|drfm_seen),
      .drfm_rank (row_cmd.rank),
      .drfm_bank (row_cmd.bank),
      .pending   (drfm_pending),
      .req_valid (drfm_req_valid),
      .req_bank  (drfm_req_bank),
      .req_row   (drfm_req_row)
  );

  // ACT block. Every pending request closes its banks to ACTs, shown or
  // not, because a rank shows only one request and the scheduler sees the
  // others through this mask alone.
  logic [NUM_BANKS-1:0] raa_block;
  logic [NUM_BANKS-1:0] rfm_block;
  logic [NUM_BANKS-1:0] ref_block;
  logic [NUM_BANKS-1:0] take_block;
  logic [NUM_BANKS-1:0] drain_block;

  assign maint.close_block = raa_block | rfm_block | ref_block | take_block | drain_block |
      drfm_pending;
  assign maint.act_block = maint.close_block | in_flight;

  // Per-rank request sources and the choice among them
  maint_t [RANKS_P-1:0]             ref_req;
  maint_t [RANKS_P-1:0]             rfm_req;
  maint_t [RANKS_P-1:0]             drfm_req;
  logic   [RANKS_P-1:0][OWED_W-1:0] owed_q;
  logic   [RANKS_P-1:0][ SET_W-1:0] ref_set;
  logic   [RANKS_P-1:0]             rfm_pending;
  logic   [RANKS_P-1:0][ SET_W-1:0] rfm_pending_set;
  logic   [RANKS_P-1:0]             ref_active;

  // Banks of one rank covered by its owed refresh. In same-bank mode that is
  // the next bank set while one refresh is owed and every set from two on,
  // because a set that takes an ACT and a few writes right after its REFsb
  // stays open for tRAS and write recovery, and at a short tREFI2 the rank
  // would then fall one refresh further behind in every round. At POSTPONE 0
  // one owed refresh is the limit already, so every set closes from one.
  // Recovery covers the whole rank in either mode (see below).
  function automatic logic [BANKS_PER_RANK_P-1:0] refresh_cover(
      input logic [OWED_W-1:0] owed, input logic per_set, input logic [SET_W-1:0] set,
      input logic [OWED_W-1:0] all_from);
    for (int i = 0; i < BANKS_PER_RANK_P; i++) begin
      refresh_cover[i] = owed != '0 &&
          (!per_set || set == SET_W'(i % SETS) || owed >= all_from);
    end
  endfunction

  logic [OWED_W-1:0] cover_all_from;

  assign cover_all_from = (cfg.cfg.ref_postpone == '0) ? OWED_W'(1) : OWED_W'(2);

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    logic   [           SET_W-1:0] set_q;
    logic   [           SET_W-1:0] set_d;
    logic                          same_bank_q;
    logic                          same_bank_d;
    logic   [          OWED_W-1:0] owed_d;
    logic   [BANKS_PER_RANK_P-1:0] ref_block_q;
    logic                          active_q;
    logic                          active_d;
    logic                          recovery_q;
    logic                          recovery_d;
    logic                          paid;
    logic                          draining;
    logic                          set_seen;
    logic   [          OWED_W-1:0] urgent_at;
    sel_e                          sel_q;
    sel_e                          sel_d;
    sel_e                          sel_now;
    sel_e                          choice;
    maint_t                        held;
    logic                          held_done;

    assign set_seen = refsb_seen[r] && SET_W'(row_cmd.bank) == set_q;
    assign same_bank[r] = same_bank_q;
    assign ref_set[r] = set_q;

    // Owed count. In same-bank mode the owed refresh is paid by the REFsb
    // of the last bank set. A count above the limit after reset stays
    // urgent until it has come down to the limit.
    assign paid = same_bank_q ? set_seen && set_q == SET_W'(SETS - 1) : refab_seen[r];
    assign urgent_at = OWED_W'(cfg.cfg.ref_postpone) + OWED_W'(1);

    always_comb begin
      owed_d = owed_q[r];
      if (tick && !paid) begin
        owed_d = (owed_q[r] == '1) ? owed_q[r] : owed_q[r] + OWED_W'(1);
      end else if (paid && !tick && owed_q[r] != '0) begin
        owed_d = owed_q[r] - OWED_W'(1);
      end
    end

    // Bank set and mode. The mode is taken only while no refresh is posted
    // and no REFsb sequence is half done, so a posted REFab never turns into
    // a REFsb or back. Reset takes it from the register file, as it does the
    // owed count, because the rank shows its urgent refresh from the first
    // cycle after reset and would otherwise keep the old mode until it owes
    // nothing.
    // In the drain the take also waits until nothing is owed. The rank can
    // show no refresh for a cycle there (after each payment, in a commit, or
    // behind an RFM or DRFM shown at the clear) while it still owes.
    always_comb begin
      set_d = set_q;
      same_bank_d = same_bank_q;
      if (same_bank_q && set_seen) begin
        set_d = (set_q == SET_W'(SETS - 1)) ? '0 : set_q + SET_W'(1);
      end
      if (set_q == '0 && sel_now != SEL_REF && !draining) begin
        same_bank_d = cfg.cfg.ref_same_bank;
      end
    end

    // Requested refresh, whenever one is owed
    assign active_d = owed_d != '0;

    // Recovery refreshes. After a reset with the DRAM initialized the whole
    // rank stays closed to ACTs until the owed count first reaches zero,
    // also if the rank takes same-bank mode on the way. The mode can change
    // while an urgent RFM is shown, and per-set cover would then open three
    // sets with up to 15 refreshes still owed.
    assign recovery_d = recovery_q && owed_d != '0;

    // The ACT block of the requested refresh is registered from the next
    // count, mode and set, so it moves in the same edge as they do.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[r]   <= owed_reset;
        active_q    <= owed_reset != '0;
        recovery_q  <= owed_reset != '0;
        set_q       <= '0;
        same_bank_q <= cfg.cfg.ref_same_bank;
        ref_block_q <= refresh_cover(owed_reset, 1'b0, '0, cover_all_from);
      end else begin
        owed_q[r]   <= owed_d;
        active_q    <= active_d;
        recovery_q  <= recovery_d;
        set_q       <= set_d;
        same_bank_q <= same_bank_d;
        ref_block_q <= refresh_cover(active_d ? owed_d : '0, same_bank_d && !recovery_d, set_d,
                                     cover_all_from);
      end
    end

    assign ref_block[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P] = ref_block_q;
    assign ref_active[r] = active_q;

    // Early close before a take of all-bank mode. The registered block only
    // moves with the take, and an ACT chosen in the cycle before it would
    // still reach a set that the new mode closes, so the whole rank closes
    // as soon as the register asks for all-bank mode while a refresh is owed.
    assign take_block[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P] =
        {BANKS_PER_RANK_P{same_bank_q && !cfg.cfg.ref_same_bank && active_q}};

    // Drain after a clear of REF_ENABLE. The whole rank closes, so no ACT
    // raises another RFM or DRFM, and the owed refresh is chosen ahead of
    // them. Without this a same-bank rank owing one refresh could wait behind
    // DRFMs of its three open sets for as long as the bit stays clear.
    assign draining = !cfg.cfg.ref_enable && active_q;
    assign drain_block[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P] = {BANKS_PER_RANK_P{draining}};

    always_comb begin
      ref_req[r].cmd  = same_bank_q ? CMD_REFSB : CMD_REFAB;
      ref_req[r].bank = same_bank_q ? BANK_W'(set_q) : '0;
      ref_req[r].row  = '0;
      if (!active_q) begin
        ref_req[r].level = MAINT_IDLE;
      end else if (owed_q[r] >= urgent_at) begin
        ref_req[r].level = MAINT_URGENT;
      end else begin
        ref_req[r].level = MAINT_PENDING;
      end
    end

    // RAA counters and RFM
    logic             rfm_valid;
    logic             rfm_urgent;
    logic [SET_W-1:0] rfm_set;
    logic             rfm_done;
    logic             rfm_shown;
    logic             rfm_stale;

    assign rfm_done = rfm_seen[r] && rfm_valid && SET_W'(row_cmd.bank) == rfm_set;
    assign rfm_shown = sel_now == SEL_RFM;

    oxl_refresh_raa #(
        .BANK_GROUPS_P    (BANK_GROUPS_P),
        .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P)
    ) u_raa (
        .clk              (clk),
        .rst_n            (rst_n),
        .dram_ready       (phy_init_done),
        .act              (act_seen && 32'(row_cmd.rank) == r),
        .act_index        (IDX_W'(row_cmd.bank)),
        .refresh_all      (refab_seen[r]),
        .refresh_set      (refsb_seen[r] || rfm_seen[r]),
        .refresh_set_index(SET_W'(row_cmd.bank)),
        .rfm_enable       (cfg.cfg.rfm_enable),
        .raaimt           (cfg.cfg.raaimt),
        .raammt           (cfg.cfg.raammt),
        .rfm_done         (rfm_done),
        .rfm_shown        (rfm_shown),
        .rfm_stale        (rfm_stale),
        .rfm_valid        (rfm_valid),
        .rfm_urgent       (rfm_urgent),
        .rfm_set          (rfm_set),
        .act_block        (raa_block[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P]),
        .rfm_block        (rfm_block[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P])
    );

    assign rfm_pending[r]     = rfm_valid;
    assign rfm_pending_set[r] = rfm_set;

    always_comb begin
      rfm_req[r].cmd  = CMD_RFM;
      rfm_req[r].bank = BANK_W'(rfm_set);
      rfm_req[r].row  = '0;
      if (!rfm_valid) rfm_req[r].level = MAINT_IDLE;
      else if (rfm_urgent) rfm_req[r].level = MAINT_URGENT;
      else rfm_req[r].level = MAINT_PENDING;
    end

    // DRFM of the lowest-numbered pending bank, always urgent. Its bank and
    // row are kept from the cycle it is chosen, because a lower bank may
    // post meanwhile.
    logic [BANK_W-1:0] drfm_bank_q;
    logic [ ROW_W-1:0] drfm_row_q;
    logic              drfm_held;
    logic              drfm_done;

    assign drfm_held = sel_q == SEL_DRFM;

    always_comb begin
      drfm_req[r].cmd   = CMD_DRFM;
      drfm_req[r].level = drfm_req_valid[r] ? MAINT_URGENT : MAINT_IDLE;
      drfm_req[r].bank  = drfm_req_bank[r];
      drfm_req[r].row   = drfm_req_row[r];
      if (drfm_held) begin
        drfm_req[r].level = MAINT_URGENT;
        drfm_req[r].bank  = drfm_bank_q;
        drfm_req[r].row   = drfm_row_q;
      end
    end

    assign drfm_done = drfm_seen[r] && row_cmd.bank == drfm_req[r].bank &&
        row_cmd.row == drfm_req[r].row;

    always_ff @(posedge clk) begin
      if (sel_d == SEL_DRFM && !drfm_held) begin
        drfm_bank_q <= drfm_req[r].bank;
        drfm_row_q  <= drfm_req[r].row;
      end
    end

    // Choice in the order urgent refresh, urgent RFM, DRFM, pending RFM and
    // pending refresh, which may still be postponed. A free rank shows its
    // best source at once, and the choice is held from the next cycle until
    // the command is on the broadcast.
    // In the cycle after a covering command the RFM request has not caught
    // up with the lowered counts, so only an urgent refresh is taken there.
    // A timing commit also takes only urgent refreshes, because RFMs owed
    // after a reset or guard DRFMs would otherwise keep the rank from ever
    // falling idle. No ACT issues meanwhile, so holding them is safe. A
    // drain puts the pending refresh ahead of the RFM and DRFM sources.
    always_comb begin
      if (ref_req[r].level == MAINT_URGENT) begin
        choice = SEL_REF;
      end else if (rfm_stale || cfg.commit_req) begin
        choice = SEL_NONE;
      end else if (draining) begin
        choice = SEL_REF;
      end else if (rfm_req[r].level == MAINT_URGENT) begin
        choice = SEL_RFM;
      end else if (drfm_req[r].level == MAINT_URGENT) begin
        choice = SEL_DRFM;
      end else if (rfm_req[r].level == MAINT_PENDING) begin
        choice = SEL_RFM;
      end else if (ref_req[r].level == MAINT_PENDING) begin
        choice = SEL_REF;
      end else begin
        choice = SEL_NONE;
      end
    end

    // A held DRFM gives way once the refresh turns urgent, because its bank
    // may need tRAS and tRP before it can issue, and under the guard another
    // DRFM is always waiting. The pending register keeps the bank blocked,
    // and the rank picks its lowest pending bank again afterwards.
    logic drfm_yield;

    assign drfm_yield = drfm_held && ref_req[r].level == MAINT_URGENT;
    assign sel_now = drfm_yield ? SEL_REF : (sel_q == SEL_NONE) ? choice : sel_q;

    // A held RFM turns urgent while a refresh is urgent behind it, so the
    // scheduler closes its banks instead of letting row hits delay the
    // refresh.
    always_comb begin
      unique case (sel_now)
        SEL_REF:  held = ref_req[r];
        SEL_RFM:  held = rfm_req[r];
        SEL_DRFM: held = drfm_req[r];
        default:  held = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
      endcase
      if (sel_now == SEL_RFM && held.level == MAINT_PENDING && ref_req[r].level == MAINT_URGENT) begin
        held.level = MAINT_URGENT;
      end
    end

    always_comb begin
      unique case (sel_now)
        SEL_REF:  held_done = same_bank_q ? set_seen : refab_seen[r];
        SEL_RFM:  held_done = rfm_done;
        SEL_DRFM: held_done = drfm_done;
        default:  held_done = 1'b0;
      endcase
    end

    assign sel_d = (held_done || held.level == MAINT_IDLE) ? SEL_NONE : sel_now;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sel_q <= SEL_NONE;
      end else begin
        sel_q <= sel_d;
      end
    end

    assign maint.req[r] = held;

    // Hammer guard. A reset with the DRAM initialized starts it, and so does
    // a window restart once the rank has taken an ACT that a table may have
    // counted. An ACT in the cycle of a restart is guarded already, because
    // its count starts the new window.
    logic                            acted_q;
    logic                            guard_q;
    logic [GUARD_W-1:0]              period;
    logic [   SETS-1:0][GUARD_W-1:0] guard_count_q;
    logic [   SETS-1:0]              guard_set_done;

    assign guard_begin[r] = restart[r] && acted_q;
    assign guard_now[r] = guard_q || guard_begin[r];
    assign guard[r] = guard_q;
    assign period = same_bank_q ? PERIOD_SAME_BANK : PERIOD_NORMAL;

    for (genvar s = 0; s < SETS; s++) begin : g_guard_set
      assign guard_set_done[s] = guard_count_q[s] >= period;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        acted_q       <= phy_init_done;
        guard_q       <= phy_init_done;
        guard_count_q <= '0;
      end else begin
        if (act_seen && 32'(row_cmd.rank) == r) acted_q <= 1'b1;
        if (guard_begin[r]) begin
          guard_q       <= 1'b1;
          guard_count_q <= '0;
        end else if (guard_q) begin
          if (&guard_set_done) guard_q <= 1'b0;
          for (int s = 0; s < SETS; s++) begin
            if ((refab_seen[r] || (refsb_seen[r] && SET_W'(row_cmd.bank) == SET_W'(s)))
                && !guard_set_done[s]) begin
              guard_count_q[s] <= guard_count_q[s] + GUARD_W'(1);
            end
          end
        end
      end
    end
  end

  // Maintenance and hammer counters
  logic [COUNT_W-1:0] refab_count_q;
  logic [COUNT_W-1:0] refsb_count_q;
  logic [COUNT_W-1:0] rfm_count_q;
  logic [COUNT_W-1:0] drfm_count_q;
  logic [COUNT_W-1:0] sat_count_q;
  logic               sat_q;
  logic               sat_event;

  assign sat_event = post_valid && post_table && post_saturated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refab_count_q <= '0;
      refsb_count_q <= '0;
      rfm_count_q   <= '0;
      drfm_count_q  <= '0;
      sat_count_q   <= '0;
      sat_q         <= 1'b0;
    end else if (cfg.pulse.cnt_clear) begin
      // A clear restarts every counter from the events of its own cycle.
      refab_count_q <= COUNT_W'(|refab_seen);
      refsb_count_q <= COUNT_W'(|refsb_seen);
      rfm_count_q   <= COUNT_W'(|rfm_seen);
      drfm_count_q  <= COUNT_W'(|drfm_seen);
      sat_count_q   <= COUNT_W'(sat_event);
      sat_q         <= sat_event;
    end else begin
      if (|refab_seen && refab_count_q != '1) refab_count_q <= refab_count_q + COUNT_W'(1);
      if (|refsb_seen && refsb_count_q != '1) refsb_count_q <= refsb_count_q + COUNT_W'(1);
      if (|rfm_seen && rfm_count_q != '1) rfm_count_q <= rfm_count_q + COUNT_W'(1);
      if (|drfm_seen && drfm_count_q != '1) drfm_count_q <= drfm_count_q + COUNT_W'(1);
      if (sat_event && sat_count_q != '1) sat_count_q <= sat_count_q + COUNT_W'(1);
      if (sat_event) sat_q <= 1'b1;
    end
  end

  // Status
  function automatic logic [3:0] owed_status(input logic [OWED_W-1:0] owed);
    return (owed > OWED_W'(15)) ? 4'd15 : 4'(owed);
  endfunction

  always_comb begin
    cfg.refresh_st = '0;
    cfg.refresh_st.owed_r0 = owed_status(owed_q[0]);
    if (RANKS_P > 1) cfg.refresh_st.owed_r1 = owed_status(owed_q[RANKS_P-1]);
    cfg.refresh_st.seed_a_zero      = seed_a_zero;
    cfg.refresh_st.seed_b_zero      = seed_b_zero;
    cfg.refresh_st.refab_count      = refab_count_q;
    cfg.refresh_st.refsb_count      = refsb_count_q;
    cfg.refresh_st.rfm_count        = rfm_count_q;
    cfg.refresh_st.drfm_count       = drfm_count_q;
    cfg.refresh_st.guard            = RANKS'(guard);
    cfg.refresh_st.frt_sat          = sat_q;
    cfg.refresh_st.frt_sat_event    = sat_event;
    cfg.refresh_st.frt_sat_count    = sat_count_q;
  end

  assign cfg.ref_mode = RANKS'(same_bank);

  // The column slot, the command fields past the row and the other settings
  // are not needed here. The refresh set, RFM request, requested refresh and
  // guard start are read only by the bound checker.
  logic unused;
  assign unused = ^{issue.slot[1], row_cmd.col, row_cmd.ap, row_cmd.phase,
                    row_cmd.tag, cfg.cfg, cfg.tim, cfg.pulse, gold, ref_set, rfm_pending,
                    rfm_pending_set, ref_active, guard_begin};

endmodule
