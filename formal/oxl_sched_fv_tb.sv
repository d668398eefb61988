// Random traffic and a random fair timing unit into the scheduler harness
module oxl_sched_fv_tb;
  import oxl_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned STOP_AT = 19800;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    rd_valid = 1'b0;
  desc_t                   rd = '0;
  logic                    wr_valid = 1'b0;
  desc_t                   wr = '0;
  logic                    stop = 1'b0;
  logic                    watch = 1'b0;
  logic        [TAG_W-1:0] spy_tag;
  logic        [      1:0] take_row = '0;
  logic                    take_col = 1'b0;
  logic        [      1:0] ready = '0;
  logic        [      3:0] eligible = '0;
  int unsigned             turn_writes = 0;
  int unsigned             cas_count = 0;
  int unsigned             watch_count = 0;
  int unsigned             watch_longest = 0;

  oxl_sched_fv u_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_valid_in(rd_valid),
      .rd_in      (rd),
      .wr_valid_in(wr_valid),
      .wr_in      (wr),
      .stop_in    (stop),
      .watch_in   (watch),
      .spy_tag    (spy_tag),
      .take_row_in(take_row),
      .take_col_in(take_col),
      .ready_in   (ready),
      .idle_in    (1'b0),
      .eligible_in(eligible)
  );

  always #5 clk = ~clk;

  function automatic desc_t random_desc(input logic write);
    desc_t d;
    d = '0;
    for (int tries = 0; tries < 8; tries++) begin
      d.tag = write ? TAG_W'(WQ_TAG_BASE + $urandom % 4) :
          TAG_W'((($urandom % 2) != 0 ? MERGE_TAG_BASE : '0) + $urandom % 4);
      if (!u_fv.outstanding_q[d.tag]) break;
    end
    d.kind = write ? KIND_WRITE : (d.tag < MERGE_TAG_BASE) ? KIND_READ : KIND_MERGE;
    d.requester = REQ_W'($urandom % 3);
    d.rank = '0;
    d.bank = BANK_W'($urandom % 2);
    d.row = ROW_W'($urandom % 2);
    d.col = COL_W'($urandom);
    return d;
  endfunction

  always @(posedge clk) begin
    if (u_fv.cas_valid) cas_count <= cas_count + 1;
    if (u_fv.turn_write) turn_writes <= turn_writes + 1;
    if (u_fv.watch_start) watch_count <= watch_count + 1;
    if (u_fv.watch_q && u_fv.cas_valid && u_fv.cas_tag == u_fv.watch_tag_q &&
        32'(u_fv.watch_counted_q) > watch_longest) begin
      watch_longest <= 32'(u_fv.watch_counted_q);
    end
  end

  initial begin
    spy_tag = TAG_W'($urandom % 8);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      stop = cycle >= STOP_AT;
      ready = 2'($urandom);
      eligible = 4'($urandom) & 4'($urandom);

      // Requests within the harness limits
      rd_valid = 1'b0;
      wr_valid = 1'b0;
      if (!u_fv.stop_q) begin
        rd = random_desc(1'b0);
        wr = random_desc(1'b1);
        // Busy and sparse stretches alternate, so the scheduler also empties
        rd_valid = ($urandom % (((cycle / 100) % 2 == 0) ? 3 : 30)) == 0 &&
            !u_fv.outstanding_q[rd.tag] &&
            u_fv.count_q < 3'(u_fv.MAX_OUTSTANDING) && u_fv.rd_count_q < 3'(u_fv.MAX_READS);
        wr_valid = ($urandom % 5) == 0 && !u_fv.outstanding_q[wr.tag] &&
            32'(u_fv.count_q) + 32'(rd_valid) < u_fv.MAX_OUTSTANDING &&
            u_fv.wr_count_q < 3'(u_fv.MAX_WRITES);
      end
      watch = ($urandom % 2) == 0;

      // Fair random timing
      take_row = ($urandom % 3 == 0) ? 2'd0 : 2'd1 + 2'($urandom % 2);
      take_col = ($urandom % 3) != 0;
      if (u_fv.due[FIN_ROW]) take_row = 2'd1;
      else if (u_fv.due[FIN_ALT]) take_row = 2'd2;
      if (u_fv.due[FIN_COL]) take_col = 1'b1;
      #1;
      if (!u_fv.banks_apart) begin
        if (!u_fv.due[FIN_ROW] && !u_fv.due[FIN_ALT]) take_row = 2'd0;
        else take_col = 1'b0;
      end
    end
    $display("scheduler harness: %0d cycles, %0d CAS, %0d watched, most counted %0d, %0d WRs in write turns",
             CYCLES, cas_count, watch_count, watch_longest, turn_writes);
    if (cas_count < CYCLES / 20 || watch_count == 0 || turn_writes == 0) begin
      $error("too little traffic for the run to mean anything");
    end
    $finish;
  end

endmodule
