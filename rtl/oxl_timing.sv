// Timing unit: bank state, every DRAM timing rule, the two PHY command slots
//
// Counters in nCK for every rule are kept per bank, per bank group and per
// rank. They hold all commands up to the previous broadcast, and the command
// on the broadcast now is added through small phase masks, so the issue stage
// of this cycle sees every command before the one it places. The issue stage
// picks one finalist per slot at its earliest legal phase and registers it as
// the next broadcast, which also drives the PHY command ports.
module oxl_timing
  import oxl_pkg::*;
  import oxl_timing_pkg::*;
#(
    parameter  int unsigned RANKS_P           = RANKS,
    parameter  int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    parameter  int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    parameter  int unsigned RECOVERY_NCK_P    = (1 << T_W) - 1,
    localparam int unsigned BANKS_PER_RANK_P  = BANK_GROUPS_P * BANKS_PER_GROUP_P
) (
    input logic              clk,
    input logic              rst_n,
    input logic              phy_init_done,
          oxl_cand_if.timing cand,
          oxl_bank_if.timing bank,
          oxl_issue_if.tx    issue,
          oxl_cfg_if.timing  cfg
);

  localparam int unsigned IDX_W = (BANKS_PER_RANK_P > 1) ? $clog2(BANKS_PER_RANK_P) : 1;
  localparam int unsigned SET_BITS = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 0;
  localparam logic [IDX_W-1:0] SET_MASK = IDX_W'(BANKS_PER_GROUP_P - 1);
  localparam int unsigned FAW_DEPTH = 4;

  // Derived separations and their effect rows
  tconst_t tc_d;
  ttable_t tab;
  logic    [1:0] swap_q;
  logic    init_q;

  timing_t t;

  assign t = cfg.tim;

  always_comb begin
    tval_t burst;
    burst = tval_t'(BURST_NCK);
    tc_d.rcd = tval_t'(t.rcd);
    tc_d.rp = tval_t'(t.rp);
    tc_d.ras = tval_t'(t.ras);
    tc_d.act_act = tmax(tval_t'(t.rc), tval_t'(t.ras) + tval_t'(t.rp));
    tc_d.act_ref = tval_t'(t.ras) + tval_t'(t.rp);
    tc_d.rtp = tval_t'(t.rtp);
    tc_d.rtp_rp = tval_t'(t.rtp) + tval_t'(t.rp);
    tc_d.wr_pre = tval_t'(t.cwl) + burst + tval_t'(t.wr);
    tc_d.wr_aprd = tsum_floor(tval_t'(t.cwl) + burst, tval_t'(t.wr), tval_t'(t.rtp));
    tc_d.wr_rp = tval_t'(t.cwl) + burst + tval_t'(t.wr) + tval_t'(t.rp);
    tc_d.rrd_s = tval_t'(t.rrd_s);
    tc_d.rrd_l = tval_t'(t.rrd_l);
    tc_d.faw = tval_t'(t.faw);
    tc_d.ccd_s = tmax(tval_t'(t.ccd_s), burst);
    tc_d.ccd_l = tmax(tval_t'(t.ccd_l), burst);
    tc_d.other_rank = burst + tval_t'(t.rank_turn);
    tc_d.rd_wr = tmax(tval_t'(t.rtw), tsum_floor(tval_t'(t.cl), burst, tval_t'(t.cwl)));
    tc_d.rd_wr_other = tmax(
        tval_t'(t.rtw), tsum_floor(tval_t'(t.cl) + burst, tval_t'(t.rank_turn), tval_t'(t.cwl)));
    tc_d.wr_rd_s = tval_t'(t.cwl) + burst + tval_t'(t.wtr_s);
    tc_d.wr_rd_l = tval_t'(t.cwl) + burst + tval_t'(t.wtr_l);
    tc_d.wr_rd_other = tsum_floor(tval_t'(t.cwl) + burst, tval_t'(t.rank_turn), tval_t'(t.cl));
    tc_d.rd_busy = tval_t'(t.cl) + burst + tval_t'(t.rank_turn);
    tc_d.wr_busy = tval_t'(t.cwl) + burst + tval_t'(t.rank_turn);
    tc_d.rfc = tval_t'(t.rfc);
    tc_d.rfcsb = tval_t'(t.rfcsb);
    tc_d.rfm = tval_t'(t.rfm);
    tc_d.drfm = tval_t'(t.drfm);
  end

  // The separations and then the effect rows are registered, so the rows lag
  // the active set by two cycles. Nothing issues in the two cycles after a
  // swap, where they differ, so no command is placed with a stale bound. The
  // register file flags the swap a cycle ahead, which keeps a compare of the
  // whole set off the issue path. Reset also holds the issue stage for those
  // two cycles, while the rows fill from the reset set.
  tconst_t tc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tc_q   <= '0;
      tab    <= '0;
      swap_q <= '1;
      init_q <= 1'b0;
    end else begin
      tc_q   <= tc_d;
      tab    <= make_table(tc_q);
      swap_q <= {swap_q[0], cfg.tim_swap};
      init_q <= phy_init_done;
    end
  end

  // Activation-bound set: the ranks' ACT rate under tFAW and tRRD_S lies
  // below one burst per burst and rank turnaround on the data bus. Only the
  // readiness report and the order in which the issue stage fills the two
  // slots depend on it, never legality, so it may lag a commit.
  logic        act_first_q;
  logic [11:0] act_window;
  logic [11:0] bus_window;

  assign act_window = (12'(t.faw) > 12'(t.rrd_s) * 12'd4) ? 12'(t.faw) : 12'(t.rrd_s) * 12'd4;
  assign bus_window = 12'd4 * 12'(RANKS_P) * (12'(BURST_NCK) + 12'(t.rank_turn));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_first_q <= 1'b0;
    end else begin
      act_first_q <= bus_window < act_window;
    end
  end

  // Current broadcast
  issue_t [SLOTS-1:0] slot_q;
  issue_t             row_cmd;
  issue_t             col_cmd;

  assign row_cmd = slot_q[0];
  assign col_cmd = slot_q[1];

  logic is_act;
  logic is_pre;
  logic is_refab;
  logic is_refsb;
  logic is_rfm;
  logic is_drfm;
  logic is_rd;
  logic is_wr;
  logic is_cas;

  assign is_act   = row_cmd.valid && row_cmd.cmd == CMD_ACT;
  assign is_pre   = row_cmd.valid && row_cmd.cmd == CMD_PRE;
  assign is_refab = row_cmd.valid && row_cmd.cmd == CMD_REFAB;
  assign is_refsb = row_cmd.valid && row_cmd.cmd == CMD_REFSB;
  assign is_rfm   = row_cmd.valid && row_cmd.cmd == CMD_RFM;
  assign is_drfm  = row_cmd.valid && row_cmd.cmd == CMD_DRFM;
  assign is_rd    = col_cmd.valid && col_cmd.cmd == CMD_RD;
  assign is_wr    = col_cmd.valid && col_cmd.cmd == CMD_WR;
  assign is_cas   = is_rd || is_wr;

  // Effects of the current broadcast, one per counter class
  effect_t  [SLOTS-1:0] act_effect;
  effect_t  [SLOTS-1:0] ref_effect;
  effect_t  [SLOTS-1:0] pre_effect;
  effect_t              cas_effect;
  effect_t              aprd_effect;
  effect_t              own_act_effect;
  effect_t              own_rd_effect;
  effect_t              own_wr_effect;
  effect_t              near_act_effect;
  effect_t              near_rd_effect;
  effect_t              near_wr_effect;
  effect_t              rank_any_effect;
  effect_t              rank_refresh_effect;
  effect_t              faw_effect;
  effect_t              same_rd_effect;
  effect_t              same_wr_effect;
  effect_t              other_rd_effect;
  effect_t              other_wr_effect;
  effect_t              busy_effect;
  ph_mask_t             bus_mask;

  always_comb begin
    effect_row_t row_act_row;
    effect_row_t row_ref_row;
    logic row_bank_cmd;
    logic [PHASE_W-1:0] p0;
    logic [PHASE_W-1:0] p1;
    p0 = row_cmd.phase;
    p1 = col_cmd.phase;
    row_bank_cmd = is_act || is_pre || is_refsb || is_rfm || is_drfm;
    unique case (1'b1)
      is_act: begin
        row_act_row = tab.act_act;
        row_ref_row = tab.act_ref;
      end
      is_pre: begin
        row_act_row = tab.rp;
        row_ref_row = tab.rp;
      end
      is_refsb: begin
        row_act_row = tab.rfcsb;
        row_ref_row = tab.rfcsb;
      end
      is_rfm: begin
        row_act_row = tab.rfm;
        row_ref_row = tab.rfm;
      end
      default: begin
        row_act_row = tab.drfm;
        row_ref_row = tab.drfm;
      end
    endcase

    act_effect[0] = pick_effect(row_bank_cmd, row_act_row, p0);
    ref_effect[0] = pick_effect(row_bank_cmd, row_ref_row, p0);
    pre_effect[0] = pick_effect(is_act, tab.ras, p0);
    cas_effect = pick_effect(is_act, tab.rcd, p0);
    own_act_effect = pick_effect(is_act, tab.rrd_l, p0);
    near_act_effect = pick_effect(is_act, tab.rrd_s, p0);
    faw_effect = pick_effect(is_act, tab.faw, p0);
    rank_any_effect = pick_effect(is_refab, tab.rfc, p0);
    rank_refresh_effect = pick_effect(is_refsb, tab.rfcsb, p0);

    act_effect[1] = pick_effect(is_cas && col_cmd.ap, is_rd ? tab.rtp_rp : tab.wr_rp, p1);
    ref_effect[1] = act_effect[1];
    pre_effect[1] = pick_effect(is_cas, is_rd ? tab.rtp : tab.wr_pre, p1);
    aprd_effect = pick_effect(is_wr, tab.wr_aprd, p1);
    own_rd_effect = pick_effect(is_cas, is_rd ? tab.ccd_l : tab.wr_rd_l, p1);
    own_wr_effect = pick_effect(is_wr, tab.ccd_l, p1);
    near_rd_effect = pick_effect(is_cas, is_rd ? tab.ccd_s : tab.wr_rd_s, p1);
    near_wr_effect = pick_effect(is_wr, tab.ccd_s, p1);
    same_rd_effect = pick_effect(1'b0, tab.rd_wr, p1);
    same_wr_effect = pick_effect(is_rd, tab.rd_wr, p1);
    other_rd_effect = pick_effect(is_cas, is_rd ? tab.other_rank : tab.wr_rd_other, p1);
    other_wr_effect = pick_effect(is_cas, is_rd ? tab.rd_wr_other : tab.other_rank, p1);
    busy_effect = pick_effect(is_cas, is_rd ? tab.rd_busy : tab.wr_busy, p1);

    bus_mask = MASK_ALL;
    if (row_cmd.valid) bus_mask = bus_mask & issue_mask(tval_t'(CMD_BUS_NCK), p0);
    if (col_cmd.valid) bus_mask = bus_mask & issue_mask(tval_t'(CMD_BUS_NCK), p1);
  end

  // Per-bank state
  logic     [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            open_now;
  logic     [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            known_now;
  logic     [RANKS_P-1:0][BANKS_PER_RANK_P-1:0][ROW_W-1:0] row_now;
  ph_mask_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            act_mask;
  ph_mask_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            ref_mask;
  ph_mask_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            cas_mask;
  ph_mask_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            pre_mask;
  ph_mask_t [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            aprd_mask;
  logic     [RANKS_P-1:0][BANKS_PER_RANK_P-1:0]            bank_expired;
  logic     [RANKS_P-1:0][BANKS_PER_RANK_P-1:0][SLOTS-1:0] bank_hit;

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank_banks
    for (genvar b = 0; b < BANKS_PER_RANK_P; b++) begin : g_bank
      logic row_rank_hit;
      logic row_single;
      logic row_set;

      assign row_rank_hit = row_cmd.valid && 32'(row_cmd.rank) == r;
      assign row_single = (is_act || is_pre || is_drfm) && 32'(row_cmd.bank) == b;
      assign row_set = (is_refsb || is_rfm) &&
          (IDX_W'(row_cmd.bank) & SET_MASK) == (IDX_W'(b) & SET_MASK);
      assign bank_hit[r][b][0] = row_rank_hit && (row_single || row_set);
      assign bank_hit[r][b][1] = is_cas && 32'(col_cmd.rank) == r && 32'(col_cmd.bank) == b;

      oxl_timing_bank u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .hit        (bank_hit[r][b]),
          .row_open   (is_act),
          .row_close  (is_pre),
          .col_close  (col_cmd.ap),
          .open_row   (row_cmd.row),
          .act_effect (act_effect),
          .ref_effect (ref_effect),
          .pre_effect (pre_effect),
          .cas_effect (cas_effect),
          .aprd_effect(aprd_effect),
          .open_now   (open_now[r][b]),
          .known_now  (known_now[r][b]),
          .row_now    (row_now[r][b]),
          .act_mask   (act_mask[r][b]),
          .ref_mask   (ref_mask[r][b]),
          .cas_mask   (cas_mask[r][b]),
          .pre_mask   (pre_mask[r][b]),
          .aprd_mask  (aprd_mask[r][b]),
          .expired    (bank_expired[r][b])
      );
    end
  end

  // Per bank group: tRRD, tCCD and tWTR. A command sets its own group to the
  // _L bound and the other groups of its rank to the _S bound, which stays
  // exact even for a set with an _S value above its _L value.
  ph_mask_t [RANKS_P-1:0][BANK_GROUPS_P-1:0]      group_act_mask;
  ph_mask_t [RANKS_P-1:0][BANK_GROUPS_P-1:0]      group_rd_mask;
  ph_mask_t [RANKS_P-1:0][BANK_GROUPS_P-1:0]      group_wr_mask;
  logic     [RANKS_P-1:0][BANK_GROUPS_P-1:0][2:0] group_expired;

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank_groups
    for (genvar g = 0; g < BANK_GROUPS_P; g++) begin : g_group
      logic    act_hit;
      logic    cas_hit;
      effect_t act_effect_g;
      effect_t rd_effect_g;
      effect_t wr_effect_g;

      assign act_hit = is_act && 32'(row_cmd.rank) == r;
      assign cas_hit = is_cas && 32'(col_cmd.rank) == r;
      assign act_effect_g = (32'(IDX_W'(row_cmd.bank) >> SET_BITS) == g) ? own_act_effect :
          near_act_effect;
      assign rd_effect_g = (32'(IDX_W'(col_cmd.bank) >> SET_BITS) == g) ? own_rd_effect :
          near_rd_effect;
      assign wr_effect_g = (32'(IDX_W'(col_cmd.bank) >> SET_BITS) == g) ? own_wr_effect :
          near_wr_effect;

      oxl_timing_cnt #(
          .W(8)
      ) u_act (
          .clk    (clk),
          .rst_n  (rst_n),
          .hit    (act_hit),
          .effect (act_effect_g),
          .mask   (group_act_mask[r][g]),
          .expired(group_expired[r][g][0])
      );

      oxl_timing_cnt #(
          .W(10)
      ) u_rd (
          .clk    (clk),
          .rst_n  (rst_n),
          .hit    (cas_hit),
          .effect (rd_effect_g),
          .mask   (group_rd_mask[r][g]),
          .expired(group_expired[r][g][1])
      );

      oxl_timing_cnt #(
          .W(10)
      ) u_wr (
          .clk    (clk),
          .rst_n  (rst_n),
          .hit    (cas_hit),
          .effect (wr_effect_g),
          .mask   (group_wr_mask[r][g]),
          .expired(group_expired[r][g][2])
      );
    end
  end

  // Per rank: tFAW, tRTW, the data bus toward the other rank, refresh
  ph_mask_t [RANKS_P-1:0]      rank_act_mask;
  ph_mask_t [RANKS_P-1:0]      rank_rd_mask;
  ph_mask_t [RANKS_P-1:0]      rank_wr_mask;
  ph_mask_t [RANKS_P-1:0]      rank_any_mask;
  ph_mask_t [RANKS_P-1:0]      rank_refresh_mask;
  logic     [RANKS_P-1:0][5:0] rank_expired;

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    logic     row_hit;
    logic     same_rank;
    effect_t  rd_effect;
    effect_t  wr_effect;
    ph_mask_t any_mask;
    ph_mask_t faw_mask;
    ph_mask_t busy_mask;
    logic     unused_busy;
    tval_t    faw_q       [FAW_DEPTH];

    assign row_hit   = row_cmd.valid && 32'(row_cmd.rank) == r;
    assign same_rank = 32'(col_cmd.rank) == r;
    assign rd_effect = same_rank ? same_rd_effect : other_rd_effect;
    assign wr_effect = same_rank ? same_wr_effect : other_wr_effect;

    oxl_timing_cnt #(
        .W(10)
    ) u_rd (
        .clk    (clk),
        .rst_n  (rst_n),
        .hit    (is_cas),
        .effect (rd_effect),
        .mask   (rank_rd_mask[r]),
        .expired(rank_expired[r][0])
    );

    oxl_timing_cnt #(
        .W(10)
    ) u_wr (
        .clk    (clk),
        .rst_n  (rst_n),
        .hit    (is_cas),
        .effect (wr_effect),
        .mask   (rank_wr_mask[r]),
        .expired(rank_expired[r][1])
    );

    // The rank-wide counter starts at its recovery wait, so no command goes
    // out before everything issued ahead of a reset has completed.
    oxl_timing_cnt #(
        .W          (T_W),
        .RESET_COUNT(RECOVERY_NCK_P)
    ) u_any (
        .clk    (clk),
        .rst_n  (rst_n),
        .hit    (row_hit),
        .effect (rank_any_effect),
        .mask   (any_mask),
        .expired(rank_expired[r][2])
    );

    oxl_timing_cnt #(
        .W(T_W)
    ) u_refresh (
        .clk    (clk),
        .rst_n  (rst_n),
        .hit    (row_hit),
        .effect (rank_refresh_effect),
        .mask   (rank_refresh_mask[r]),
        .expired(rank_expired[r][3])
    );

    // Burst end, only for the idle report
    oxl_timing_cnt #(
        .W(10)
    ) u_busy (
        .clk    (clk),
        .rst_n  (rst_n),
        .hit    (is_cas),
        .effect (busy_effect),
        .mask   (busy_mask),
        .expired(rank_expired[r][4])
    );

    // Four-deep tFAW window, newest first. The ACT on the broadcast now is
    // not in the window yet, so the bound for the next cycle is the third
    // entry when it is this rank's ACT and the fourth otherwise. Both masks
    // are registered from the next window.
    tval_t    faw_d        [FAW_DEPTH];
    ph_mask_t faw_third_q;
    ph_mask_t faw_fourth_q;

    always_comb begin
      for (int i = 0; i < FAW_DEPTH; i++) begin
        faw_d[i] = (faw_q[i] > tval_t'(NCK_PER_CYCLE)) ? faw_q[i] - tval_t'(NCK_PER_CYCLE) : '0;
      end
      if (row_hit && faw_effect.valid) begin
        faw_d[0] = faw_effect.offset;
        for (int i = 1; i < FAW_DEPTH; i++) begin
          faw_d[i] = (faw_q[i-1] > tval_t'(NCK_PER_CYCLE)) ?
              faw_q[i-1] - tval_t'(NCK_PER_CYCLE) : '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < FAW_DEPTH; i++) faw_q[i] <= '0;
        faw_third_q  <= MASK_ALL;
        faw_fourth_q <= MASK_ALL;
      end else begin
        for (int i = 0; i < FAW_DEPTH; i++) faw_q[i] <= faw_d[i];
        faw_third_q  <= count_mask(faw_d[FAW_DEPTH-2]);
        faw_fourth_q <= count_mask(faw_d[FAW_DEPTH-1]);
      end
    end

    always_comb begin
      rank_expired[r][5] = 1'b1;
      for (int i = 0; i < FAW_DEPTH; i++) begin
        if (faw_q[i] != '0) rank_expired[r][5] = 1'b0;
      end
    end

    assign faw_mask = (row_hit && faw_effect.valid) ? faw_third_q : faw_fourth_q;
    assign rank_act_mask[r] = faw_mask & any_mask;
    assign rank_any_mask[r] = any_mask;
    assign unused_busy = ^busy_mask;
  end

  // Issue stage
  logic issue_enable;
  logic bubble_q;

  assign issue_enable = init_q && !(|swap_q);

  oxl_timing_issue #(
      .RANKS_P          (RANKS_P),
      .BANK_GROUPS_P    (BANK_GROUPS_P),
      .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (issue_enable),
      .row_first        (act_first_q),
      .fin              (cand.fin),
      .bubble_req       (issue.bubble_req),
      .open_now         (open_now),
      .known_now        (known_now),
      .row_now          (row_now),
      .act_mask         (act_mask),
      .ref_mask         (ref_mask),
      .cas_mask         (cas_mask),
      .pre_mask         (pre_mask),
      .aprd_mask        (aprd_mask),
      .group_act_mask   (group_act_mask),
      .group_rd_mask    (group_rd_mask),
      .group_wr_mask    (group_wr_mask),
      .rank_act_mask    (rank_act_mask),
      .rank_rd_mask     (rank_rd_mask),
      .rank_wr_mask     (rank_wr_mask),
      .rank_any_mask    (rank_any_mask),
      .rank_refresh_mask(rank_refresh_mask),
      .bus_mask         (bus_mask[NCK_PER_CYCLE-1:0]),
      .slot_q           (slot_q),
      .bubble_q         (bubble_q),
      .issued_q         (cand.issued),
      .rejected_q       (cand.rejected)
  );

  assign issue.slot   = slot_q;
  assign issue.bubble = bubble_q;

  // Readiness toward the scheduler. Bit MASK_AHEAD of each mask tells whether
  // the command may go in the cycle after next, which is the cycle the
  // scheduler's next finalists will be placed in.
  // At an activation-bound set tFAW and tRRD hold every bank of the rank
  // back alike in most cycles, so the tree would see no ACT ready and pick
  // by age alone, often a bank still within its tRC when the rank frees up.
  // Those rank and group bounds are left out of act_ok there, and the tree
  // then prefers banks that are ready by their own timing.
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.open   <= '1;
      bank.row    <= '0;
      bank.act_ok <= '0;
      bank.rd_ok  <= '0;
      bank.wr_ok  <= '0;
      bank.pre_ok <= '0;
      idle_q      <= 1'b0;
    end else begin
      for (int r = 0; r < RANKS_P; r++) begin
        for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
          int unsigned flat;
          int unsigned g;
          flat = r * BANKS_PER_RANK_P + b;
          g = b >> SET_BITS;
          bank.open[flat] <= open_now[r][b];
          bank.row[flat] <= row_now[r][b];
          bank.act_ok[flat] <= !open_now[r][b] && act_mask[r][b][MASK_AHEAD] &&
              rank_any_mask[r][MASK_AHEAD] && (act_first_q || (group_act_mask[r][g][MASK_AHEAD] &&
              rank_act_mask[r][MASK_AHEAD]));
          bank.rd_ok[flat] <= open_now[r][b] && known_now[r][b] && cas_mask[r][b][MASK_AHEAD] &&
              group_rd_mask[r][g][MASK_AHEAD] && rank_rd_mask[r][MASK_AHEAD] &&
              rank_any_mask[r][MASK_AHEAD];
          bank.wr_ok[flat] <= open_now[r][b] && known_now[r][b] && cas_mask[r][b][MASK_AHEAD] &&
              group_wr_mask[r][g][MASK_AHEAD] && rank_wr_mask[r][MASK_AHEAD] &&
              rank_any_mask[r][MASK_AHEAD];
          bank.pre_ok[flat] <= open_now[r][b] && pre_mask[r][b][MASK_AHEAD] &&
              rank_any_mask[r][MASK_AHEAD];
        end
      end
      idle_q <= ~|open_now && &bank_expired && &group_expired && &rank_expired &&
          !row_cmd.valid && !col_cmd.valid;
    end
  end

  // The command chosen this cycle is on the broadcast when idle is read
  assign bank.idle = idle_q && !slot_q[0].valid && !slot_q[1].valid;

  // Fields this unit does not read
  logic unused;
  assign unused = ^{cfg.cfg, t.refi, row_cmd.col, row_cmd.ap, row_cmd.tag, col_cmd.row,
                    col_cmd.col, col_cmd.tag, faw_effect.mask, bus_mask[MASK_AHEAD]};

endmodule
