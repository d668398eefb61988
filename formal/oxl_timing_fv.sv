// Timing unit at one rank of two banks against a DRAM rule monitor
//
// Finalists, the host's bubble request and its in-flight bits come straight
// from free inputs, so every command, bank, row, column and hold is tried. We keep a shadow of every bank and the distance in nCK
// from each earlier command to the start of the current cycle, saturated
// at FAR, and check every command on the broadcast against it in DRAM clock
// order. A distance is negative while an auto-precharge is still ahead.
// Banks start open with an unknown row, as after a reset with the DRAM
// initialized, and the recovery wait is cut to a few cycles so that the
// cover task reaches commands within its depth.
module oxl_timing_fv
  import oxl_pkg::*;
#(
    parameter int unsigned RECOVERY_NCK_FV = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     phy_init_done,
    input cand_t [FIN_PER_RANK-1:0] fin_in,
    input logic                     bubble_req_in,
    input logic                     act_bound_in
);

  localparam int unsigned RANKS_FV = 1;
  localparam int unsigned GROUPS_FV = 1;
  localparam int unsigned PER_GROUP_FV = 2;
  localparam int unsigned BANKS_FV = GROUPS_FV * PER_GROUP_FV;
  localparam int unsigned SET_BITS = (PER_GROUP_FV > 1) ? $clog2(PER_GROUP_FV) : 0;
  localparam int unsigned IDX_W = (BANKS_FV > 1) ? $clog2(BANKS_FV) : 1;

  // Small timing set, so the counters drain in a few cycles. tFAW is above
  // four tRRD_L and two tRC, so the window really limits two banks, and tWR
  // minus tRTP is above tWTR_L, so the auto-precharge bound of a RD after a
  // WR is not hidden behind tWTR.
  localparam timing_t TIMING_FV = '{
      cl: 8'd5,
      cwl: 8'd3,
      rcd: 8'd3,
      rp: 8'd3,
      ras: 8'd5,
      rc: 8'd8,
      rrd_s: 8'd2,
      rrd_l: 8'd4,
      ccd_s: 8'd4,
      ccd_l: 8'd5,
      faw: 8'd20,
      wtr_s: 8'd1,
      wtr_l: 8'd3,
      rtp: 8'd2,
      wr: 8'd8,
      rtw: 8'd5,
      rank_turn: 8'd1,
      rfc: 12'd14,
      rfcsb: 12'd10,
      rfm: 12'd9,
      drfm: 12'd11,
      refi: 16'd100
  };

  localparam int T_CL = int'(TIMING_FV.cl);
  localparam int T_CWL = int'(TIMING_FV.cwl);
  localparam int T_WR_PRE = T_CWL + int'(BURST_NCK) + int'(TIMING_FV.wr);

  // Rule numbers, one assertion each
  typedef enum int unsigned {
    RULE_STATE = 0,
    RULE_RCD   = 1,
    RULE_RP    = 2,
    RULE_RAS   = 3,
    RULE_RC    = 4,
    RULE_RRD   = 5,
    RULE_FAW   = 6,
    RULE_CCD   = 7,
    RULE_WTR   = 8,
    RULE_RTW   = 9,
    RULE_RTP   = 10,
    RULE_WR    = 11,
    RULE_BUSY  = 12,
    RULE_DATA  = 13,
    RULE_BUS   = 14,
    RULE_QUIET = 15
  } rule_e;
  localparam int unsigned RULES = 16;

  typedef logic signed [7:0] dist_t;
  localparam dist_t FAR = 8'sd32;

  typedef struct packed {
    logic [BANKS_FV-1:0]            open;
    logic [BANKS_FV-1:0]            known;
    logic [BANKS_FV-1:0][ROW_W-1:0] row;
    dist_t [BANKS_FV-1:0]           act;
    dist_t [BANKS_FV-1:0]           pre;
    dist_t [BANKS_FV-1:0]           rd;
    dist_t [BANKS_FV-1:0]           wr;
    dist_t [BANKS_FV-1:0]           refsb;
    dist_t [BANKS_FV-1:0]           rfm;
    dist_t [BANKS_FV-1:0]           drfm;
    dist_t [GROUPS_FV-1:0]          group_act;
    dist_t [GROUPS_FV-1:0]          group_rd;
    dist_t [GROUPS_FV-1:0]          group_wr;
    dist_t [3:0]                    faw;
    dist_t                          rank_rd;
    dist_t                          rank_wr;
    dist_t                          refab;
    dist_t                          rank_refsb;
    dist_t                          bus;
  } hist_t;

  // Design under test
  oxl_cand_if #(.NUM_RANKS(RANKS_FV)) cand ();
  oxl_bank_if #(.NUM_BANKS(BANKS_FV)) bank ();
  oxl_issue_if issue ();
  oxl_cfg_if cfg ();

  // The set is taken with tRANK 0 or 1, fixed at reset. At tRANK 0 the
  // activation bound of one rank lies below the data-bus ceiling, which
  // changes the readiness report and lets the row slot choose first, so both
  // orders of the issue stage are proved. One rank never uses tRANK for a
  // rule.
  logic    act_bound_q;
  timing_t timing_set;

  always_ff @(posedge clk) begin
    if (!rst_n) act_bound_q <= act_bound_in;
  end

  always_comb begin
    timing_set = TIMING_FV;
    if (act_bound_q) timing_set.rank_turn = 8'd0;
  end

  assign cand.fin[0] = fin_in;
  assign cfg.tim = timing_set;
  assign cfg.tim_swap = 1'b0;
  assign issue.bubble_req = bubble_req_in;
  assign cfg.cfg = '0;

  oxl_timing #(
      .RANKS_P          (RANKS_FV),
      .BANK_GROUPS_P    (GROUPS_FV),
      .BANKS_PER_GROUP_P(PER_GROUP_FV),
      .RECOVERY_NCK_P   (RECOVERY_NCK_FV)
  ) u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .cand         (cand),
      .bank         (bank),
      .issue        (issue),
      .cfg          (cfg)
  );

  // Environment
  logic started_q = 1'b0;
  logic init_seen_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) init_seen_q <= 1'b0;
    else if (phy_init_done) init_seen_q <= 1'b1;
  end

  // Reset once at the start, and phy_init_done never falls once raised
  u_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);
  u_reset_once :
  assume property (@(posedge clk) !started_q || rst_n);
  u_init_stays :
  assume property (@(posedge clk) !(started_q && init_seen_q) || phy_init_done);

  // Rule monitor
  function automatic int sep(input dist_t d, input logic [PHASE_W-1:0] q);
    return int'(d) + int'(q);
  endfunction

  function automatic logic in_set(input int unsigned b, input logic [BANK_W-1:0] bank_field);
    return (b & (PER_GROUP_FV - 1)) == (int'(bank_field) & (PER_GROUP_FV - 1));
  endfunction

  function automatic dist_t age(input dist_t d);
    return (d >= FAR - 8'sd4) ? FAR : d + 8'sd4;
  endfunction

  function automatic int auto_pre_at(input hist_t h, input issue_t c, input int unsigned b);
    int own;
    int ras;
    own = int'(c.phase) + ((c.cmd == CMD_RD) ? int'(TIMING_FV.rtp) : T_WR_PRE);
    ras = -int'(h.act[b]) + int'(TIMING_FV.ras);
    return (own > ras) ? own : ras;
  endfunction

  function automatic logic [RULES-1:0] check(input hist_t h, input issue_t c, input logic col_slot);
    logic        [  RULES-1:0] bad;
    int unsigned               b;
    int unsigned               g;
    logic        [PHASE_W-1:0] q;
    int                        diff;
    int                        at;
    bad = '0;
    q   = c.phase;
    b   = int'(c.bank[IDX_W-1:0]);
    g   = b >> SET_BITS;

    if (c.valid) begin
      if (col_slot) begin
        if (!(c.cmd inside {CMD_RD, CMD_WR})) bad[RULE_STATE] = 1'b1;
      end else begin
        if (!(c.cmd inside {CMD_ACT, CMD_PRE, CMD_REFAB, CMD_REFSB, CMD_RFM, CMD_DRFM})) begin
          bad[RULE_STATE] = 1'b1;
        end
      end
      if (c.rank != '0) bad[RULE_STATE] = 1'b1;
      if (c.cmd != CMD_REFAB && int'(c.bank) >= BANKS_FV) bad[RULE_STATE] = 1'b1;

      // Every command
      if (sep(h.bus, q) < int'(CMD_BUS_NCK)) bad[RULE_BUS] = 1'b1;
      if (sep(h.refab, q) < int'(TIMING_FV.rfc)) bad[RULE_BUSY] = 1'b1;

      unique case (c.cmd)
        CMD_ACT: begin
          if (h.open[b]) bad[RULE_STATE] = 1'b1;
          if (sep(h.pre[b], q) < int'(TIMING_FV.rp)) bad[RULE_RP] = 1'b1;
          if (sep(h.act[b], q) < int'(TIMING_FV.rc)) bad[RULE_RC] = 1'b1;
          for (int unsigned k = 0; k < GROUPS_FV; k++) begin
            if (sep(h.group_act[k], q) < int'((k == g) ? TIMING_FV.rrd_l : TIMING_FV.rrd_s)) begin
              bad[RULE_RRD] = 1'b1;
            end
          end
          if (sep(h.faw[3], q) < int'(TIMING_FV.faw)) bad[RULE_FAW] = 1'b1;
          if (sep(h.refsb[b], q) < int'(TIMING_FV.rfcsb)) bad[RULE_BUSY] = 1'b1;
          if (sep(h.rfm[b], q) < int'(TIMING_FV.rfm)) bad[RULE_BUSY] = 1'b1;
          if (sep(h.drfm[b], q) < int'(TIMING_FV.drfm)) bad[RULE_BUSY] = 1'b1;
        end
        CMD_PRE: begin
          if (!h.open[b]) bad[RULE_STATE] = 1'b1;
          if (sep(h.act[b], q) < int'(TIMING_FV.ras)) bad[RULE_RAS] = 1'b1;
          if (sep(h.rd[b], q) < int'(TIMING_FV.rtp)) bad[RULE_RTP] = 1'b1;
          if (sep(h.wr[b], q) < T_WR_PRE) bad[RULE_WR] = 1'b1;
        end
        CMD_RD, CMD_WR: begin
          if (!h.open[b] || !h.known[b] || h.row[b] != c.row) bad[RULE_STATE] = 1'b1;
          if (sep(h.act[b], q) < int'(TIMING_FV.rcd)) bad[RULE_RCD] = 1'b1;
          for (int unsigned k = 0; k < GROUPS_FV; k++) begin
            if (c.cmd == CMD_RD) begin
              if (sep(h.group_rd[k], q) < int'((k == g) ? TIMING_FV.ccd_l : TIMING_FV.ccd_s)) begin
                bad[RULE_CCD] = 1'b1;
              end
              if (sep(
                      h.group_wr[k], q
                  ) < T_CWL + int'(BURST_NCK) +
                      int'((k == g) ? TIMING_FV.wtr_l : TIMING_FV.wtr_s)) begin
                bad[RULE_WTR] = 1'b1;
              end
            end else begin
              if (sep(h.group_wr[k], q) < int'((k == g) ? TIMING_FV.ccd_l : TIMING_FV.ccd_s)) begin
                bad[RULE_CCD] = 1'b1;
              end
            end
          end
          if (c.cmd == CMD_WR && sep(h.rank_rd, q) < int'(TIMING_FV.rtw)) bad[RULE_RTW] = 1'b1;

          // Bursts of one rank must not overlap on the data bus
          if (c.cmd == CMD_RD) begin
            diff = sep(h.rank_wr, q) + T_CL - T_CWL;
            if (diff < int'(BURST_NCK) && diff > -int'(BURST_NCK)) bad[RULE_DATA] = 1'b1;
            if (sep(h.rank_rd, q) < int'(BURST_NCK)) bad[RULE_DATA] = 1'b1;
          end else begin
            diff = sep(h.rank_rd, q) + T_CWL - T_CL;
            if (diff < int'(BURST_NCK) && diff > -int'(BURST_NCK)) bad[RULE_DATA] = 1'b1;
            if (sep(h.rank_wr, q) < int'(BURST_NCK)) bad[RULE_DATA] = 1'b1;
          end

          // The auto-precharge must meet the PRE rules of its bank too
          if (c.ap) begin
            at = auto_pre_at(h, c, b);
            if (at + int'(h.rd[b]) < int'(TIMING_FV.rtp)) bad[RULE_RTP] = 1'b1;
            if (at + int'(h.wr[b]) < T_WR_PRE) bad[RULE_WR] = 1'b1;
          end
        end
        CMD_REFAB, CMD_REFSB, CMD_RFM: begin
          for (int unsigned k = 0; k < BANKS_FV; k++) begin
            if (c.cmd == CMD_REFAB || in_set(k, c.bank)) begin
              if (h.open[k]) bad[RULE_STATE] = 1'b1;
              if (sep(h.pre[k], q) < int'(TIMING_FV.rp)) bad[RULE_RP] = 1'b1;
              if (sep(h.refsb[k], q) < int'(TIMING_FV.rfcsb)) bad[RULE_BUSY] = 1'b1;
              if (sep(h.rfm[k], q) < int'(TIMING_FV.rfm)) bad[RULE_BUSY] = 1'b1;
              if (sep(h.drfm[k], q) < int'(TIMING_FV.drfm)) bad[RULE_BUSY] = 1'b1;
            end
          end
          if (c.cmd != CMD_RFM && sep(h.rank_refsb, q) < int'(TIMING_FV.rfcsb)) begin
            bad[RULE_BUSY] = 1'b1;
          end
        end
        CMD_DRFM: begin
          if (h.open[b]) bad[RULE_STATE] = 1'b1;
          if (sep(h.pre[b], q) < int'(TIMING_FV.rp)) bad[RULE_RP] = 1'b1;
          if (sep(h.refsb[b], q) < int'(TIMING_FV.rfcsb)) bad[RULE_BUSY] = 1'b1;
          if (sep(h.rfm[b], q) < int'(TIMING_FV.rfm)) bad[RULE_BUSY] = 1'b1;
          if (sep(h.drfm[b], q) < int'(TIMING_FV.drfm)) bad[RULE_BUSY] = 1'b1;
        end
        default: bad[RULE_STATE] = 1'b1;
      endcase
    end
    return bad;
  endfunction

  function automatic hist_t apply(input hist_t h, input issue_t c);
    hist_t       n;
    int unsigned b;
    int unsigned g;
    dist_t       now;
    n   = h;
    b   = int'(c.bank[IDX_W-1:0]);
    g   = b >> SET_BITS;
    now = -dist_t'(c.phase);
    if (c.valid) begin
      n.bus = now;
      unique case (c.cmd)
        CMD_ACT: begin
          n.open[b] = 1'b1;
          n.known[b] = 1'b1;
          n.row[b] = c.row;
          n.act[b] = now;
          n.group_act[g] = now;
          n.faw = {h.faw[2:0], now};
        end
        CMD_PRE: begin
          n.open[b] = 1'b0;
          n.pre[b]  = now;
        end
        CMD_RD, CMD_WR: begin
          if (c.cmd == CMD_RD) begin
            n.rd[b] = now;
            n.group_rd[g] = now;
            n.rank_rd = now;
          end else begin
            n.wr[b] = now;
            n.group_wr[g] = now;
            n.rank_wr = now;
          end
          if (c.ap) begin
            n.open[b] = 1'b0;
            n.pre[b]  = -dist_t'(auto_pre_at(h, c, b));
          end
        end
        CMD_REFAB: n.refab = now;
        CMD_REFSB, CMD_RFM: begin
          if (c.cmd == CMD_REFSB) n.rank_refsb = now;
          for (int unsigned k = 0; k < BANKS_FV; k++) begin
            if (in_set(k, c.bank)) begin
              if (c.cmd == CMD_REFSB) n.refsb[k] = now;
              else n.rfm[k] = now;
            end
          end
        end
        CMD_DRFM:  n.drfm[b] = now;
        default:   ;
      endcase
    end
    return n;
  endfunction

  function automatic hist_t age_all(input hist_t h);
    hist_t n;
    n = h;
    for (int unsigned k = 0; k < BANKS_FV; k++) begin
      n.act[k]   = age(h.act[k]);
      n.pre[k]   = age(h.pre[k]);
      n.rd[k]    = age(h.rd[k]);
      n.wr[k]    = age(h.wr[k]);
      n.refsb[k] = age(h.refsb[k]);
      n.rfm[k]   = age(h.rfm[k]);
      n.drfm[k]  = age(h.drfm[k]);
    end
    for (int unsigned k = 0; k < GROUPS_FV; k++) begin
      n.group_act[k] = age(h.group_act[k]);
      n.group_rd[k]  = age(h.group_rd[k]);
      n.group_wr[k]  = age(h.group_wr[k]);
    end
    for (int unsigned k = 0; k < 4; k++) n.faw[k] = age(h.faw[k]);
    n.rank_rd    = age(h.rank_rd);
    n.rank_wr    = age(h.rank_wr);
    n.refab      = age(h.refab);
    n.rank_refsb = age(h.rank_refsb);
    n.bus        = age(h.bus);
    return n;
  endfunction

  function automatic hist_t hist_reset();
    hist_t n;
    n.open  = '1;
    n.known = '0;
    n.row   = '0;
    for (int unsigned k = 0; k < BANKS_FV; k++) begin
      n.act[k]   = FAR;
      n.pre[k]   = FAR;
      n.rd[k]    = FAR;
      n.wr[k]    = FAR;
      n.refsb[k] = FAR;
      n.rfm[k]   = FAR;
      n.drfm[k]  = FAR;
    end
    for (int unsigned k = 0; k < GROUPS_FV; k++) begin
      n.group_act[k] = FAR;
      n.group_rd[k]  = FAR;
      n.group_wr[k]  = FAR;
    end
    for (int unsigned k = 0; k < 4; k++) n.faw[k] = FAR;
    n.rank_rd    = FAR;
    n.rank_wr    = FAR;
    n.refab      = FAR;
    n.rank_refsb = FAR;
    n.bus        = FAR;
    return n;
  endfunction

  // Cycles since reset, saturated once the recovery wait is over. It reads 1
  // in the first cycle after reset.
  localparam int unsigned QUIET_MAX = RECOVERY_NCK_FV / NCK_PER_CYCLE + 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_MAX + 1);

  logic [QUIET_W-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) quiet_q <= '0;
    else if (32'(quiet_q) < QUIET_MAX) quiet_q <= quiet_q + 1'b1;
  end

  // Commands of this cycle in DRAM clock order
  hist_t              hist_q;
  hist_t              hist_mid;
  hist_t              hist_end;
  issue_t             first;
  issue_t             second;
  logic               first_col;
  logic   [RULES-1:0] bad;

  always_comb begin
    first_col = issue.slot[1].valid &&
        (!issue.slot[0].valid || issue.slot[1].phase < issue.slot[0].phase);
    first = first_col ? issue.slot[1] : issue.slot[0];
    second = first_col ? issue.slot[0] : issue.slot[1];
    hist_mid = apply(hist_q, first);
    hist_end = apply(hist_mid, second);
    bad = check(hist_q, first, first_col) | check(hist_mid, second, !first_col);
    for (int k = 0; k < SLOTS; k++) begin
      if (issue.slot[k].valid && 4 * (int'(quiet_q) - 1) + int'(issue.slot[k].phase) <
          int'(RECOVERY_NCK_FV)) begin
        bad[RULE_QUIET] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hist_q <= hist_reset();
    else hist_q <= age_all(hist_end);
  end

  // Finalists of the previous cycle
  cand_t [FIN_PER_RANK-1:0] fin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) fin_q <= '0;
    else fin_q <= fin_in;
  end

  logic [FIN_PER_RANK-1:0] result_ok;
  logic [FIN_PER_RANK-1:0] match_ok;
  logic                    no_phantom;

  always_comb begin
    for (int k = 0; k < FIN_PER_RANK; k++) begin
      issue_t s;
      s = issue.slot[(k==FIN_COL)?1 : 0];
      result_ok[k] = fin_q[k].valid ? (cand.issued[0][k] ^ cand.rejected[0][k]) :
          !(cand.issued[0][k] || cand.rejected[0][k]);
      match_ok[k] = !cand.issued[0][k] || (s.valid && s.cmd == fin_q[k].cmd &&
          s.rank == '0 && s.bank == fin_q[k].bank && s.row == fin_q[k].row &&
          (k != FIN_COL || (s.col == fin_q[k].col && s.ap == fin_q[k].ap &&
                            s.tag == fin_q[k].tag)));
    end
    no_phantom = (!issue.slot[0].valid || cand.issued[0][FIN_ROW] || cand.issued[0][FIN_ALT]) &&
        (!issue.slot[1].valid || cand.issued[0][FIN_COL]) &&
        !(cand.issued[0][FIN_ROW] && cand.issued[0][FIN_ALT]);
  end

  // Column holds. A bubble is granted on request unless granted in the cycle
  // before, and the column finalist of a bubble cycle is rejected.
  logic bubble_req_q;
  logic bubble_prev_q;
  logic hold_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bubble_req_q  <= 1'b0;
      bubble_prev_q <= 1'b0;
    end else begin
      bubble_req_q <= bubble_req_in;
      bubble_prev_q <= issue.bubble;
    end
  end

  assign hold_ok = issue.bubble == (bubble_req_q && !bubble_prev_q) &&
      !(issue.bubble && (issue.slot[1].valid || cand.issued[0][FIN_COL]));

  // Shadow bank state agrees with the readiness port
  logic shadow_ok;

  always_comb begin
    shadow_ok = 1'b1;
    for (int k = 0; k < BANKS_FV; k++) begin
      if (bank.open[k] != hist_q.open[k]) shadow_ok = 1'b0;
      if (hist_q.open[k] && hist_q.known[k] && bank.row[k] != hist_q.row[k]) shadow_ok = 1'b0;
    end
  end

  logic checking;
  assign checking = started_q && rst_n;

  a_state :
  assert property (@(posedge clk) !checking || !bad[RULE_STATE]);
  a_trcd :
  assert property (@(posedge clk) !checking || !bad[RULE_RCD]);
  a_trp :
  assert property (@(posedge clk) !checking || !bad[RULE_RP]);
  a_tras :
  assert property (@(posedge clk) !checking || !bad[RULE_RAS]);
  a_trc :
  assert property (@(posedge clk) !checking || !bad[RULE_RC]);
  a_trrd :
  assert property (@(posedge clk) !checking || !bad[RULE_RRD]);
  a_tfaw :
  assert property (@(posedge clk) !checking || !bad[RULE_FAW]);
  a_tccd :
  assert property (@(posedge clk) !checking || !bad[RULE_CCD]);
  a_twtr :
  assert property (@(posedge clk) !checking || !bad[RULE_WTR]);
  a_trtw :
  assert property (@(posedge clk) !checking || !bad[RULE_RTW]);
  a_trtp :
  assert property (@(posedge clk) !checking || !bad[RULE_RTP]);
  a_twr :
  assert property (@(posedge clk) !checking || !bad[RULE_WR]);
  a_refresh_busy :
  assert property (@(posedge clk) !checking || !bad[RULE_BUSY]);
  a_data_bus :
  assert property (@(posedge clk) !checking || !bad[RULE_DATA]);
  a_command_bus :
  assert property (@(posedge clk) !checking || !bad[RULE_BUS]);
  a_recovery_quiet :
  assert property (@(posedge clk) !checking || !bad[RULE_QUIET]);

  a_one_result :
  assert property (@(posedge clk) !checking || &result_ok);
  a_issued_matches :
  assert property (@(posedge clk) !checking || &match_ok);
  a_no_phantom :
  assert property (@(posedge clk) !checking || no_phantom);
  a_no_issue_before_init :
  assert property (@(posedge clk) !checking || init_seen_q ||
                   !(issue.slot[0].valid || issue.slot[1].valid));
  a_shadow :
  assert property (@(posedge clk) !checking || shadow_ok);
  a_column_holds :
  assert property (@(posedge clk) !checking || hold_ok);

  // Reachability of the interesting commands
  c_faw_limited_act :
  cover property (@(posedge clk) checking && issue.slot[0].valid && issue.slot[0].cmd == CMD_ACT &&
                  sep(
      hist_q.faw[3], issue.slot[0].phase
  ) < int'(TIMING_FV.faw) + 4);
  c_rd_ap_after_wr :
  cover property (@(posedge clk) checking && issue.slot[1].valid && issue.slot[1].cmd == CMD_RD &&
                  issue.slot[1].ap && hist_q.wr[issue.slot[1].bank[IDX_W-1:0]] < FAR);
  c_recovery_pre :
  cover property (@(posedge clk) checking && issue.slot[0].valid && issue.slot[0].cmd == CMD_PRE &&
                  !hist_q.known[issue.slot[0].bank[IDX_W-1:0]]);
  c_both_slots :
  cover property (@(posedge clk) checking && issue.slot[0].valid && issue.slot[1].valid);
  c_bubble_beside_row :
  cover property (@(posedge clk) checking && issue.bubble && issue.slot[0].valid);

endmodule
