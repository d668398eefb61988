// Checks for the refresh unit
module oxl_refresh_chk
  import oxl_pkg::*;
#(
    parameter  int unsigned RANKS_P           = RANKS,
    parameter  int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    localparam int unsigned OWED_W            = 5
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ref_enable,
    input logic   [        3:0]             ref_postpone,
    input logic   [RANKS_P-1:0][OWED_W-1:0] owed,
    input maint_t [RANKS_P-1:0]             req,
    input issue_t                           row_cmd
);

  localparam int unsigned SET_BITS = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 1;

  // The request match reads the command, rank, bank and row
  logic unused;
  assign unused = ^{row_cmd.col, row_cmd.ap, row_cmd.phase, row_cmd.tag};

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    logic [OWED_W-1:0] bound;
    logic              seen;
    logic              seen_q;

    assign bound = OWED_W'(ref_postpone) + OWED_W'(1);

    // The request's own command on the broadcast
    always_comb begin
      seen = row_cmd.valid && 32'(row_cmd.rank) == r && row_cmd.cmd == req[r].cmd;
      if (req[r].cmd inside {CMD_REFSB, CMD_RFM}) begin
        seen = seen && row_cmd.bank[SET_BITS-1:0] == req[r].bank[SET_BITS-1:0];
      end
      if (req[r].cmd == CMD_DRFM) begin
        seen = seen && row_cmd.bank == req[r].bank && row_cmd.row == req[r].row;
      end
      if (req[r].level == MAINT_IDLE) seen = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) seen_q <= 1'b0;
      else seen_q <= seen;
    end

    // No tick may take a rank past POSTPONE + 1 owed refreshes
    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) owed[r] > $past(
        owed[r]
    ) |-> owed[r] <= bound)
    else $error("rank %0d owes %0d refreshes, bound %0d", r, owed[r], bound);

    a_owed_step :
    assert property (@(posedge clk) disable iff (!rst_n) {1'b0, owed[r]} <= {1'b0, $past(
        owed[r]
    )} + (OWED_W + 1)'(1));

    a_disabled_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_enable |=> owed[r] == '0);

    // A posted request keeps its command until that command issues
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        req[r].level
    ) != MAINT_IDLE && !seen_q && req[r].level != MAINT_IDLE |-> req[r].cmd == $past(
        req[r].cmd
    ) && req[r].bank == $past(
        req[r].bank
    ) && req[r].row == $past(
        req[r].row
    ));

    a_urgent_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[r].level == MAINT_URGENT && req[r].cmd inside {CMD_REFAB, CMD_REFSB} |->
        owed[r] >= bound);

    a_level_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[r].level inside {MAINT_IDLE, MAINT_PENDING, MAINT_URGENT});
  end

endmodule

bind oxl_refresh oxl_refresh_chk #(
    .RANKS_P          (RANKS_P),
    .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P)
) u_refresh_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ref_enable  (cfg.cfg.ref_enable),
    .ref_postpone(cfg.cfg.ref_postpone),
    .owed        (owed_q),
    .req         (maint.req),
    .row_cmd     (row_cmd)
);
