// Candidate of one bank
//
// The bank picks the head of its active queue (writes in drain mode, reads
// otherwise, the other queue when the active one has nothing eligible) and
// turns it into ACT, RD, WR or PRE against the open row. Maintenance and the
// timing commit suppress ACTs and force precharges. The candidate is
// registered as the first stage of the arbitration tree.
module oxl_sched_cand
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input head_t rd_head,
    input head_t wr_head,
    input logic  wr_allowed,

    input logic             open,
    input logic [ROW_W-1:0] open_row,

    input logic act_ok,
    input logic rd_ok,
    input logic wr_ok,
    input logic pre_ok,

    input logic                  drain,
    input logic [REQUESTERS-1:0] blacklist,
    input logic                  maint_pending,
    input logic                  maint_urgent,
    input logic                  act_block,
    input logic                  quiesce,

    input  logic       kill,
    output bank_cand_t cand_q
);

  logic rd_avail;
  logic wr_avail;
  logic use_wr;
  logic have;
  head_t sel;
  logic hit;
  logic act_suppress;
  bank_cand_t cand;

  assign rd_avail = rd_head.valid;
  assign wr_avail = wr_head.valid && wr_allowed;
  assign use_wr = drain ? wr_avail : wr_avail && !rd_avail;
  assign sel = use_wr ? wr_head : rd_head;
  assign have = use_wr || sel.valid;
  assign hit = open && sel.row == open_row;
  assign act_suppress = maint_pending || act_block || quiesce;

  always_comb begin
    cand = '{
        valid: 1'b0,
        prio: '0,
        cmd: CMD_NOP,
        row: sel.row,
        col: sel.col,
        ap: !sel.next_hit,
        tag: sel.tag
    };
    cand.prio[PRIO_CLEAN] = !(have && blacklist[sel.requester]);
    cand.prio[PRIO_PREFER] = drain ? use_wr || sel.merge : !use_wr;
    cand.prio[PRIO_AGE_W-1:0] = age_bucket(sel.age);

    if (!open) begin
      if (have && !act_suppress) begin
        cand.valid = 1'b1;
        cand.cmd = CMD_ACT;
        cand.prio[PRIO_READY] = act_ok;
      end
    end else if (maint_urgent || quiesce) begin
      cand.valid = 1'b1;
      cand.cmd = CMD_PRE;
      cand.prio[PRIO_URGENT] = maint_urgent;
      cand.prio[PRIO_READY] = pre_ok;
    end else if (have && hit) begin
      cand.valid = 1'b1;
      cand.cmd = use_wr ? CMD_WR : CMD_RD;
      cand.prio[PRIO_READY] = use_wr ? wr_ok : rd_ok;
    end else if (have || maint_pending) begin
      cand.valid = 1'b1;
      cand.cmd = CMD_PRE;
      cand.prio[PRIO_READY] = pre_ok;
    end

    // Precharges with no request behind them close a bank for maintenance
    // or the commit, so they go ahead of ordinary requests of any age.
    if (cand.cmd == CMD_PRE) begin
      cand.row = open_row;
      if (!have || maint_urgent || quiesce) begin
        cand.prio[PRIO_CLEAN] = 1'b1;
        cand.prio[PRIO_PREFER] = 1'b1;
        cand.prio[PRIO_AGE_W-1:0] = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand;
      cand_q.valid <= cand.valid && !kill;
    end
  end

endmodule
