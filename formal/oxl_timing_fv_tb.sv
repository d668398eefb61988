// Random finalists into the timing harness, so Verilator runs its assertions
module oxl_timing_fv_tb;
  import oxl_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           phy_init_done = 1'b0;
  cand_t       [FIN_PER_RANK-1:0] fin = '0;
  logic                           bubble_req = 1'b0;
  logic                           act_bound = 1'b0;
  int unsigned                    bubbles = 0;
  int unsigned                    issued_row = 0;
  int unsigned                    issued_col = 0;

  oxl_timing_fv u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .fin_in       (fin),
      .bubble_req_in(bubble_req),
      .act_bound_in (act_bound)
  );

  always #5 clk = ~clk;

  // Row finalists are mostly ACT and PRE, and one bank index in eight is
  // out of range on purpose
  function automatic cand_t random_cand(input logic col_slot);
    cand_t       c;
    int unsigned pick;
    c = '0;
    c.valid = ($urandom % 4) != 0;
    c.prio = PRIO_W'($urandom);
    pick = $urandom % 16;
    if (col_slot) c.cmd = (pick < 7) ? CMD_RD : (pick < 14) ? CMD_WR : cmd_e'($urandom % 9);
    else if (pick < 6) c.cmd = CMD_ACT;
    else if (pick < 11) c.cmd = CMD_PRE;
    else c.cmd = cmd_e'($urandom % 9);
    c.rank = '0;
    c.bank = (($urandom % 8) == 0) ? BANK_W'(2 + $urandom % 30) : BANK_W'($urandom % 2);
    c.row  = ROW_W'($urandom % 2);
    c.col  = COL_W'($urandom);
    c.ap   = ($urandom % 3) == 0;
    c.tag  = TAG_W'($urandom);
    return c;
  endfunction

  always @(posedge clk) begin
    if (u_fv.issue.slot[0].valid) issued_row <= issued_row + 1;
    if (u_fv.issue.slot[1].valid) issued_col <= issued_col + 1;
    if (u_fv.issue.bubble) bubbles <= bubbles + 1;
  end

  initial begin
    act_bound = ^32'($urandom);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 6) phy_init_done = 1'b1;
      fin[FIN_ROW] = random_cand(1'b0);
      fin[FIN_ALT] = random_cand(1'b0);
      fin[FIN_COL] = random_cand(1'b1);
      // The host drops its request once it sees the bubble
      if (u_fv.issue.bubble) bubble_req = 1'b0;
      else if (($urandom % 32) == 0) bubble_req = 1'b1;
    end
    $display(
        "timing harness: %0d cycles, %0d row and %0d column commands issued, %0d bubbles, ACT phase first %0b",
        CYCLES, issued_row, issued_col, bubbles, u_fv.u_timing.act_first_q);
    if (issued_row < CYCLES / 20 || issued_col < CYCLES / 50 || bubbles == 0) begin
      $error("too few commands issued for the run to mean anything");
    end
    $finish;
  end

endmodule
