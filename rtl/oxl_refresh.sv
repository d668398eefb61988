// Refresh unit: owed refreshes per rank and the maintenance request of each rank
//
// One interval timer starts when phy_init_done rises and adds an owed refresh
// to every rank each tREFI. A rank's refresh is pending while it owes one and
// turns urgent when it owes POSTPONE + 1, which leaves the scheduler a whole
// tREFI before the bound would break. Each rank posts one maintenance request
// at a time, chosen among refresh, RFM and DRFM, and holds it until its
// command appears on the broadcast.
module oxl_refresh
  import oxl_pkg::*;
#(
    parameter int unsigned RANKS_P           = RANKS,
    // Sizes the per-bank hammer state, which is not built yet
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned BANK_GROUPS_P     = BANK_GROUPS,
    /* verilator lint_on UNUSEDPARAM */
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
  localparam int unsigned REFI_W = 18;
  localparam int unsigned COUNT_W = 16;

  typedef enum logic [1:0] {
    SEL_NONE = 2'd0,
    SEL_REF  = 2'd1,
    SEL_RFM  = 2'd2,
    SEL_DRFM = 2'd3
  } sel_e;

  issue_t row_cmd;

  assign row_cmd = issue.slot[0];

  // Interval timer, in nCK left until the next owed refresh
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
    end else if (!cfg.cfg.ref_enable) begin
      refi_left_q <= refi;
    end else if (tick) begin
      // Carry the remainder so the average interval is exact
      refi_left_q <= (refi_left_q + refi > REFI_W'(NCK_PER_CYCLE)) ?
          refi_left_q + refi - REFI_W'(NCK_PER_CYCLE) : '0;
    end else begin
      refi_left_q <= refi_left_q - REFI_W'(NCK_PER_CYCLE);
    end
  end

  // Per-rank request sources and the choice among them
  maint_t [RANKS_P-1:0]             ref_req;
  maint_t [RANKS_P-1:0]             rfm_req;
  maint_t [RANKS_P-1:0]             drfm_req;
  logic   [RANKS_P-1:0][OWED_W-1:0] owed_q;
  logic   [RANKS_P-1:0]             refab_seen;
  logic   [RANKS_P-1:0]             refsb_seen;
  logic   [RANKS_P-1:0]             rfm_seen;
  logic   [RANKS_P-1:0]             drfm_seen;

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    logic   [ SET_W-1:0] set_q;
    logic                same_bank_q;
    logic                paid;
    logic                set_seen;
    logic   [OWED_W-1:0] urgent_at;
    sel_e                sel_q;
    sel_e                sel_d;
    sel_e                sel_now;
    sel_e                choice;
    maint_t              held;
    logic                held_done;

    assign refab_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_REFAB && 32'(row_cmd.rank) == r;
    assign refsb_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_REFSB && 32'(row_cmd.rank) == r;
    assign set_seen = refsb_seen[r] && SET_W'(row_cmd.bank) == set_q;
    assign rfm_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_RFM && 32'(row_cmd.rank) == r;
    assign drfm_seen[r] = row_cmd.valid && row_cmd.cmd == CMD_DRFM && 32'(row_cmd.rank) == r;

    // Owed count. In same-bank mode the owed refresh is paid by the REFsb
    // of the last bank set.
    assign paid = same_bank_q ? set_seen && set_q == SET_W'(SETS - 1) : refab_seen[r];
    assign urgent_at = OWED_W'(cfg.cfg.ref_postpone) + OWED_W'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[r] <= '0;
      end else if (!cfg.cfg.ref_enable) begin
        owed_q[r] <= '0;
      end else if (tick && !paid) begin
        owed_q[r] <= (owed_q[r] == '1) ? owed_q[r] : owed_q[r] + OWED_W'(1);
      end else if (paid && !tick && owed_q[r] != '0) begin
        owed_q[r] <= owed_q[r] - OWED_W'(1);
      end
    end

    // Bank set and mode. The mode is taken only while no refresh is posted
    // and no REFsb sequence is half done, so a posted REFab never turns into
    // a REFsb or back.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        set_q       <= '0;
        same_bank_q <= 1'b0;
      end else begin
        if (same_bank_q && set_seen) begin
          set_q <= (set_q == SET_W'(SETS - 1)) ? '0 : set_q + SET_W'(1);
        end
        if (set_q == '0 && sel_now != SEL_REF) begin
          same_bank_q <= cfg.cfg.ref_same_bank;
        end
      end
    end

    always_comb begin
      ref_req[r].cmd  = same_bank_q ? CMD_REFSB : CMD_REFAB;
      ref_req[r].bank = same_bank_q ? BANK_W'(set_q) : '0;
      ref_req[r].row  = '0;
      if (owed_q[r] == '0) begin
        ref_req[r].level = MAINT_IDLE;
      end else if (owed_q[r] >= urgent_at) begin
        ref_req[r].level = MAINT_URGENT;
      end else begin
        ref_req[r].level = MAINT_PENDING;
      end
    end

    // Hammer management sources, driven idle until RFM and DRFM are built
    assign rfm_req[r]  = '{level: MAINT_IDLE, cmd: CMD_RFM, bank: '0, row: '0};
    assign drfm_req[r] = '{level: MAINT_IDLE, cmd: CMD_DRFM, bank: '0, row: '0};

    // Choice among refresh, RFM and DRFM. A free rank shows its best source
    // at once, and the choice is held from the next cycle until the command
    // is on the broadcast.
    always_comb begin
      if (ref_req[r].level == MAINT_URGENT) begin
        choice = SEL_REF;
      end else if (rfm_req[r].level == MAINT_URGENT) begin
        choice = SEL_RFM;
      end else if (drfm_req[r].level == MAINT_URGENT) begin
        choice = SEL_DRFM;
      end else if (ref_req[r].level == MAINT_PENDING) begin
        choice = SEL_REF;
      end else if (rfm_req[r].level == MAINT_PENDING) begin
        choice = SEL_RFM;
      end else if (drfm_req[r].level == MAINT_PENDING) begin
        choice = SEL_DRFM;
      end else begin
        choice = SEL_NONE;
      end
    end

    assign sel_now = (sel_q == SEL_NONE) ? choice : sel_q;

    always_comb begin
      unique case (sel_now)
        SEL_REF:  held = ref_req[r];
        SEL_RFM:  held = rfm_req[r];
        SEL_DRFM: held = drfm_req[r];
        default:  held = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
      endcase
    end

    always_comb begin
      unique case (sel_now)
        SEL_REF: held_done = same_bank_q ? set_seen : refab_seen[r];
        SEL_RFM: held_done = rfm_seen[r] && row_cmd.bank == rfm_req[r].bank;
        SEL_DRFM: begin
          held_done = drfm_seen[r] && row_cmd.bank == drfm_req[r].bank &&
              row_cmd.row == drfm_req[r].row;
        end
        default: held_done = 1'b0;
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
  end

  assign maint.act_block = '0;

  // Maintenance counters
  logic [COUNT_W-1:0] refab_count_q;
  logic [COUNT_W-1:0] refsb_count_q;
  logic [COUNT_W-1:0] rfm_count_q;
  logic [COUNT_W-1:0] drfm_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.pulse.cnt_clear) begin
      refab_count_q <= '0;
      refsb_count_q <= '0;
      rfm_count_q   <= '0;
      drfm_count_q  <= '0;
    end else begin
      if (|refab_seen && refab_count_q != '1) refab_count_q <= refab_count_q + COUNT_W'(1);
      if (|refsb_seen && refsb_count_q != '1) refsb_count_q <= refsb_count_q + COUNT_W'(1);
      if (|rfm_seen && rfm_count_q != '1) rfm_count_q <= rfm_count_q + COUNT_W'(1);
      if (|drfm_seen && drfm_count_q != '1) drfm_count_q <= drfm_count_q + COUNT_W'(1);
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
    cfg.refresh_st.refab_count = refab_count_q;
    cfg.refresh_st.refsb_count = refsb_count_q;
    cfg.refresh_st.rfm_count   = rfm_count_q;
    cfg.refresh_st.drfm_count  = drfm_count_q;
  end

  // Inputs for hammer management and the commit, not read yet
  logic unused;
  assign unused = ^{cfg.commit_req, issue.slot[1], row_cmd.col, row_cmd.ap, row_cmd.phase,
                    row_cmd.tag, cfg.cfg, cfg.tim, cfg.pulse};

endmodule
