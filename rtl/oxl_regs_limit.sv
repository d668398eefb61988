// Programming-limit check of the register block
//
// A checked APB write starts this unit in its setup phase with the values it
// would put in force, and the unit judges the commit and postponement limits
// over a fixed 17-cycle schedule. Refresh is taken in every mode that the
// register or a rank still holds. The two register-by-register products
// (MAINT_HIT + 1 times t_step, and POSTPONE times tREFI) are formed by
// shift and add, one multiplier bit per cycle, so no stage holds more than
// one add or compare. The timing set must stay stable until done.
module oxl_regs_limit
  import oxl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start,
    input  timing_t       tim,
    input  logic    [3:0] postpone,
    input  logic    [7:0] maint_hit,
    input  logic          same_bank,
    input  logic          all_bank,
    input  logic          ref_enable,
    output logic          done,
    output logic          pass
);

  localparam int unsigned STEP_W = 5;
  localparam int unsigned MULT_W = 9;
  localparam int unsigned LEVEL_W = 4;
  localparam logic [STEP_W-1:0] STEP_MUL = STEP_W'(3);
  localparam logic [STEP_W-1:0] STEP_SUM = STEP_MUL + STEP_W'(MULT_W);
  localparam logic [STEP_W-1:0] STEP_MAX = STEP_SUM + STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_NEED = STEP_MAX + STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_JUDGE = STEP_NEED + STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_DONE = STEP_JUDGE + STEP_W'(1);

  // 32 PREs, each behind one row command of the other rank
  localparam int unsigned PRE_NCK = 256;
  localparam int unsigned COMMIT_FIXED_NCK = 332;

  typedef logic [9:0] nck10_t;
  typedef logic [10:0] nck11_t;
  typedef logic [11:0] nck12_t;
  typedef logic [13:0] nck14_t;
  typedef logic [14:0] nck15_t;
  typedef logic [15:0] nck16_t;
  typedef logic [16:0] nck17_t;
  typedef logic [19:0] nck20_t;
  typedef logic [23:0] nck24_t;

  function automatic nck14_t max14(input nck14_t a, input nck14_t b);
    return (a > b) ? a : b;
  endfunction

  logic               running_q;
  logic [STEP_W-1:0]  step_q;
  logic [ MULT_W-1:0] mult_q;
  logic [LEVEL_W-1:0] level_q;
  logic               same_bank_q;
  logic               all_bank_q;
  logic               enable_q;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      step_q    <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      step_q    <= '0;
    end else if (running_q) begin
      step_q <= step_q + STEP_W'(1);
      if (step_q == STEP_DONE) running_q <= 1'b0;
    end
  end

  assign done = running_q && step_q == STEP_DONE;

  // Values in force, taken at the start
  always_ff @(posedge clk) begin
    if (start) begin
      mult_q      <= MULT_W'(maint_hit) + MULT_W'(1);
      level_q     <= (postpone == '0) ? LEVEL_W'(1) : postpone;
      same_bank_q <= same_bank;
      all_bank_q  <= all_bank;
      enable_q    <= ref_enable;
    end
  end

  // Stage 1: single turnarounds and maxima
  nck10_t pair_read_q;
  nck10_t pair_write_q;
  nck10_t other_q;
  nck10_t tail_q;
  nck11_t commit_close_q;
  nck12_t commit_maint_q;
  nck14_t commit_payment_q;
  nck14_t refresh_q;

  logic   [7:0] cas_spread;
  logic   [7:0] ccd_rtw;
  nck10_t       write_to_read;
  nck10_t       write_recovery;
  nck10_t       commit_open;

  assign write_to_read  = nck10_t'(tim.cwl) + nck10_t'(4) + nck10_t'(tim.wtr_l);
  assign write_recovery = nck10_t'(tim.cwl) + nck10_t'(4) + nck10_t'(tim.wr);
  assign cas_spread     = (tim.cl > tim.cwl) ? tim.cl - tim.cwl : tim.cwl - tim.cl;
  assign ccd_rtw        = (tim.ccd_l > tim.rtw) ? tim.ccd_l : tim.rtw;
  assign commit_open    = (nck10_t'(tim.ras) > write_recovery) ? nck10_t'(tim.ras) : write_recovery;

  always_ff @(posedge clk) begin
    if (running_q && step_q == STEP_W'(0)) begin
      pair_read_q      <= nck10_t'(ccd_rtw);
      pair_write_q     <= (nck10_t'(tim.ccd_l) > write_to_read) ? nck10_t'(tim.ccd_l) : write_to_read;
      other_q          <= nck10_t'(4) + nck10_t'(tim.rank_turn) + nck10_t'(cas_spread);
      tail_q           <= (nck10_t'(tim.rtp) > write_recovery) ? nck10_t'(tim.rtp) : write_recovery;
      commit_close_q   <= nck11_t'(commit_open) + nck11_t'(tim.rp);
      commit_maint_q   <= nck12_t'(max14(max14(nck14_t'(tim.rfc), nck14_t'(tim.rfcsb)),
                                         max14(nck14_t'(tim.rfm), nck14_t'(tim.drfm))));
      commit_payment_q <= max14(nck14_t'(tim.rfc), {tim.rfcsb, 2'b00});
      refresh_q        <= max14(same_bank_q ? {tim.rfcsb, 2'b00} : '0,
                                all_bank_q ? nck14_t'(tim.rfc) : '0);
    end
  end

  // Stage 2: pair spacing, other rank, tails and the commit sum
  nck11_t pair_q;
  nck10_t other_max_q;
  nck11_t base_q;
  nck16_t commit_sum_q;
  nck15_t close_tail_q;

  always_ff @(posedge clk) begin
    if (running_q && step_q == STEP_W'(1)) begin
      pair_q       <= nck11_t'(pair_read_q) + nck11_t'(pair_write_q);
      other_max_q  <= (nck10_t'(tim.rtw) > other_q) ? nck10_t'(tim.rtw) : other_q;
      base_q       <= nck11_t'(tim.rcd) + nck11_t'(tail_q);
      commit_sum_q <= nck16_t'(commit_close_q) + {3'd0, commit_maint_q, 1'b0} +
          {1'b0, commit_payment_q, 1'b0};
      close_tail_q <= nck15_t'(tim.rp) + nck15_t'(PRE_NCK) + nck15_t'(refresh_q);
    end
  end

  // Stage 3: t_step and T_commit in nCK, rounded up to whole cycles
  nck12_t step_nck_q;
  nck17_t commit_nck_q;
  nck17_t commit_round;

  assign commit_round = nck17_t'(commit_sum_q) + nck17_t'(3);

  always_ff @(posedge clk) begin
    if (running_q && step_q == STEP_W'(2)) begin
      step_nck_q   <= nck12_t'(pair_q) + {1'b0, other_max_q, 1'b0} + nck12_t'(8);
      commit_nck_q <= nck17_t'(COMMIT_FIXED_NCK) + {commit_round[16:2], 2'b00};
    end
  end

  // Products, most significant multiplier bit first
  nck20_t close_prod_q;
  nck20_t avail_q;
  logic   commit_ok_q;
  int unsigned mul_index;

  assign mul_index = 32'(step_q - STEP_MUL);

  always_ff @(posedge clk) begin
    if (running_q && step_q == STEP_W'(2)) begin
      close_prod_q <= '0;
      avail_q      <= '0;
    end else if (running_q && step_q >= STEP_MUL && step_q < STEP_SUM) begin
      close_prod_q <= {close_prod_q[18:0], 1'b0} +
          (mult_q[MULT_W-1-mul_index] ? nck20_t'(step_nck_q) : '0);
      if (mul_index < LEVEL_W) begin
        avail_q <= {avail_q[18:0], 1'b0} +
            (level_q[LEVEL_W-1-mul_index] ? nck20_t'(tim.refi) : '0);
      end
    end
    if (running_q && step_q == STEP_MUL) begin
      commit_ok_q <= commit_nck_q < nck17_t'(tim.refi);
    end
  end

  // Close time, need and verdict
  nck24_t close_sum_q;
  nck24_t close_max_q;
  nck24_t need_q;

  always_ff @(posedge clk) begin
    if (running_q && step_q == STEP_SUM) begin
      close_sum_q <= nck24_t'(base_q) + {close_prod_q, 4'd0};
    end
    if (running_q && step_q == STEP_MAX) begin
      close_max_q <= (close_sum_q > nck24_t'(tim.ras)) ? close_sum_q : nck24_t'(tim.ras);
    end
    if (running_q && step_q == STEP_NEED) begin
      need_q <= close_max_q + nck24_t'(close_tail_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass <= 1'b0;
    end else if (running_q && step_q == STEP_JUDGE) begin
      pass <= !enable_q || (commit_ok_q && nck24_t'(avail_q) > need_q);
    end
  end

  logic unused;
  assign unused = ^{commit_round[1:0], tim.rc, tim.rrd_s, tim.rrd_l, tim.ccd_s, tim.faw, tim.wtr_s};

endmodule
