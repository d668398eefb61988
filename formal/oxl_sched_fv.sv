// Scheduler at one rank of two banks with an abstract timing unit
//
// Descriptors come from free inputs with unique tags. The abstract timing
// unit issues or rejects each finalist at will, but only commands that fit
// the bank state, and it never rejects legal finalists at one position more
// than FAIR_K - 1 times in a row. Cycles with no finalist there do not break
// the run, because a rejected bank is masked for a cycle or two before it
// comes back. We count every tag from enqueue to its CAS on the broadcast,
// and watch one read of a blacklisted requester among free competing reads
// and writes, which include a writer that keeps the read's bank's write
// queue full. Write-slot eligibility follows the host's rule: it rises at
// will and falls only when the slot's WR issues, and every slot is eligible
// once the input stops. Both banks start open with an unknown row, as after
// a reset with the DRAM initialized.
module oxl_sched_fv
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 3,
    parameter int unsigned MAX_READS = 3,
    parameter int unsigned MAX_WRITES = 3,
    parameter bit NARROW = 1'b0,
    parameter bit BOUND_ONLY = 1'b0,
    parameter bit READ_PER_BANK = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_valid_in,
    input desc_t             rd_in,
    input logic              wr_valid_in,
    input desc_t             wr_in,
    input logic              stop_in,
    input logic              watch_in,
    input logic  [TAG_W-1:0] spy_tag,
    input logic  [      1:0] take_row_in,
    input logic              take_col_in,
    input logic  [      1:0] ready_in,
    input logic              idle_in,
    input logic  [      3:0] eligible_in
);

  localparam int unsigned RANKS_FV = 1;
  localparam int unsigned GROUPS_FV = 1;
  localparam int unsigned PER_GROUP_FV = 2;
  localparam int unsigned BANKS_FV = GROUPS_FV * PER_GROUP_FV;
  localparam int unsigned SLOTS_FV = 4;
  localparam int unsigned SLOTS_USED = NARROW ? 2 : SLOTS_FV;

  // Requests share the top age bucket from this age on, so a watched read
  // is there soon after the blacklist age limit, as it is at full size with
  // the reset limits
  localparam int unsigned AGE_TOP_FV = 3;

  // Fairness of the abstract timing unit and drain bound; a request may
  // need a PRE, an ACT and its column command, each taken on the second try
  localparam int unsigned FAIR_K = 2;
  localparam int unsigned DRAIN_M = MAX_OUTSTANDING * 40;


  localparam cfg_t CFG_FV = '{
      req_id_lsb: 3'd0,
      rob_cap: 7'd16,
      rd_latency: 6'd20,
      fwd_wait: 8'd16,
      wq_high: 6'd2,
      wq_low: 6'd0,
      wr_age_limit: 12'd4095,
      bl_enable: 1'b1,
      bl_threshold: 8'd1,
      bl_interval: 16'd1000,
      bl_age_limit: 12'd2,
      sched_enable: 1'b1,
      drain_wr_max: 8'd2,
      drain_wr_min: 8'd1,
      drain_rd_min: 8'd1,
      rd_age_limit: 12'd3,
      row_hit_limit: 8'd2,
      maint_hit_limit: 8'd1,
      ref_enable: 1'b0,
      ref_same_bank: 1'b0,
      ref_postpone: 4'd0,
      rfm_enable: 1'b0,
      raaimt: 8'd0,
      raammt: 10'd0,
      drfm_enable: 1'b0,
      frt_window_log2: 4'd0,
      post_level: 20'd0,
      sampler_enable: 1'b0,
      sampler_prob: 16'd0,
      seed_a: 32'd1,
      seed_b: 32'd1,
      patrol_enable: 1'b0,
      patrol_interval: 24'd0,
      demand_enable: 1'b0,
      auto_mark_enable: 1'b0,
      bucket_threshold: 8'd0,
      bucket_leak: 24'd0
  };

  // Design under test
  oxl_desc_if desc ();
  oxl_wq_if wq ();
  oxl_maint_if #(
      .NUM_RANKS(RANKS_FV),
      .NUM_BANKS(BANKS_FV)
  ) maint ();
  oxl_bank_if #(.NUM_BANKS(BANKS_FV)) bank ();
  oxl_cand_if #(.NUM_RANKS(RANKS_FV)) cand ();
  oxl_issue_if issue ();
  oxl_cfg_if cfg ();

  // Tags are built from two free bits and a kind bit, so yosys sees the
  // other pool entries as never written and removes them. The narrow
  // harness also keeps one row bit, one column bit, two requesters and two
  // write slots.
  desc_t rd_desc;
  desc_t wr_desc;
  logic [SLOTS_FV-1:0] eligible_q;

  always_comb begin
    rd_desc = rd_in;
    rd_desc.tag = {rd_in.tag[TAG_W-1], 4'b0000, rd_in.tag[1:0]};
    wr_desc = wr_in;
    wr_desc.tag = {2'b11, 3'b000, wr_in.tag[1:0]};
    if (NARROW) begin
      rd_desc.tag = {rd_in.tag[TAG_W-1], 5'b00000, rd_in.tag[0]};
      rd_desc.row = ROW_W'(rd_in.row[0]);
      rd_desc.col = COL_W'(rd_in.col[0]);
      rd_desc.requester = REQ_W'(rd_in.requester[0]);
      wr_desc.row = ROW_W'(wr_in.row[0]);
      wr_desc.col = COL_W'(wr_in.col[0]);
      wr_desc.requester = REQ_W'(wr_in.requester[0]);
      wr_desc.tag = {2'b11, 4'b0000, wr_in.tag[0]};
    end
  end

  assign desc.rd_valid = rd_valid_in;
  assign desc.rd = rd_desc;
  assign desc.wr_valid = wr_valid_in;
  assign desc.wr = wr_desc;
  assign wq.eligible = WQ_DEPTH'(eligible_q);
  assign wq.cancel = '0;
  assign maint.req = '0;
  assign maint.act_block = '0;
  assign maint.close_block = '0;
  assign bank.open = '0;
  assign bank.row = '0;
  assign bank.act_ok = {BANKS_FV{ready_in[0]}};
  assign bank.rd_ok = {BANKS_FV{ready_in[1]}};
  assign bank.wr_ok = {BANKS_FV{ready_in[1]}};
  assign bank.pre_ok = {BANKS_FV{ready_in[0]}};
  assign bank.idle = idle_in;
  assign cfg.cfg = CFG_FV;
  assign cfg.tim = TIMING_DEFAULT;
  assign cfg.pulse = '0;
  assign cfg.commit_req = 1'b0;

  oxl_sched #(
      .RANKS_P          (RANKS_FV),
      .BANK_GROUPS_P    (GROUPS_FV),
      .BANKS_PER_GROUP_P(PER_GROUP_FV),
      .AGE_TOP_P        (AGE_TOP_FV)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc),
      .wq   (wq),
      .maint(maint),
      .bank (bank),
      .cand (cand),
      .issue(issue),
      .cfg  (cfg)
  );

  // Reset once at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  u_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);
  u_reset_once :
  assume property (@(posedge clk) !started_q || rst_n);

  // Abstract timing unit
  cand_t [FIN_PER_RANK-1:0] fin_q;
  logic [BANKS_FV-1:0] open_q;
  logic [BANKS_FV-1:0][ROW_W-1:0] row_q;
  logic [FIN_PER_RANK-1:0] legal;
  logic [FIN_PER_RANK-1:0] take;
  logic [FIN_PER_RANK-1:0][1:0] reject_run_q;

  function automatic logic fits(input cand_t c, input logic [BANKS_FV-1:0] open,
                                input logic [BANKS_FV-1:0][ROW_W-1:0] row, input logic col_slot);
    logic in_range;
    logic b;
    in_range = c.rank == '0 && int'(c.bank) < BANKS_FV;
    b = c.bank[0];
    if (!c.valid || !in_range) return 1'b0;
    if (col_slot) return (c.cmd == CMD_RD || c.cmd == CMD_WR) && open[b] && row[b] == c.row;
    if (c.cmd == CMD_ACT) return !open[b];
    if (c.cmd == CMD_PRE) return open[b];
    return 1'b0;
  endfunction

  always_comb begin
    legal[FIN_ROW] = fits(fin_q[FIN_ROW], open_q, row_q, 1'b0);
    legal[FIN_ALT] = fits(fin_q[FIN_ALT], open_q, row_q, 1'b0);
    legal[FIN_COL] = fits(fin_q[FIN_COL], open_q, row_q, 1'b1);
    take[FIN_ROW]  = legal[FIN_ROW] && take_row_in == 2'd1;
    take[FIN_ALT]  = legal[FIN_ALT] && take_row_in == 2'd2;
    take[FIN_COL]  = legal[FIN_COL] && take_col_in;
  end

  // The row and column commands of one cycle go to different banks, and
  // a legal finalist rejected FAIR_K - 1 times in a row is issued next.
  logic [FIN_PER_RANK-1:0] due;
  logic                    banks_apart;

  always_comb begin
    for (int k = 0; k < FIN_PER_RANK; k++) begin
      due[k] = legal[k] && 32'(reject_run_q[k]) >= FAIR_K - 1;
    end
    banks_apart = !(take[FIN_COL] && (take[FIN_ROW] || take[FIN_ALT])) ||
        fin_q[FIN_COL].bank != (take[FIN_ROW] ? fin_q[FIN_ROW].bank : fin_q[FIN_ALT].bank);
  end

  u_banks_apart :
  assume property (@(posedge clk) banks_apart);
  u_fair_row :
  assume property (@(posedge clk) !due[FIN_ROW] || take[FIN_ROW]);
  u_fair_alt :
  assume property (@(posedge clk) !due[FIN_ALT] || due[FIN_ROW] || take[FIN_ALT]);
  u_fair_col :
  assume property (@(posedge clk) !due[FIN_COL] || take[FIN_COL]);

  cand_t row_taken;

  assign row_taken = take[FIN_ROW] ? fin_q[FIN_ROW] : fin_q[FIN_ALT];

  always_comb begin
    issue.slot = '0;
    for (int k = 0; k < FIN_PER_RANK; k++) begin
      cand.issued[0][k]   = take[k];
      cand.rejected[0][k] = fin_q[k].valid && !take[k];
    end
    if (take[FIN_ROW] || take[FIN_ALT]) begin
      issue.slot[0] = '{
          valid: 1'b1,
          cmd: row_taken.cmd,
          rank: row_taken.rank,
          bank: row_taken.bank,
          row: row_taken.row,
          col: '0,
          ap: 1'b0,
          phase: 2'd0,
          tag: '0
      };
    end
    if (take[FIN_COL]) begin
      issue.slot[1] = '{
          valid: 1'b1,
          cmd: fin_q[FIN_COL].cmd,
          rank: fin_q[FIN_COL].rank,
          bank: fin_q[FIN_COL].bank,
          row: fin_q[FIN_COL].row,
          col: fin_q[FIN_COL].col,
          ap: fin_q[FIN_COL].ap,
          phase: 2'd2,
          tag: fin_q[FIN_COL].tag
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_q <= '0;
      open_q <= '1;
      row_q <= '0;
      reject_run_q <= '0;
    end else begin
      fin_q <= cand.fin[0];
      for (int k = 0; k < FIN_PER_RANK; k++) begin
        if (take[k]) reject_run_q[k] <= '0;
        else if (legal[k] && reject_run_q[k] != 2'd3) reject_run_q[k] <= reject_run_q[k] + 2'd1;
      end
      if (issue.slot[0].valid) begin
        open_q[issue.slot[0].bank[0]] <= issue.slot[0].cmd == CMD_ACT;
        row_q[issue.slot[0].bank[0]]  <= issue.slot[0].row;
      end
      if (issue.slot[1].valid && issue.slot[1].ap) open_q[issue.slot[1].bank[0]] <= 1'b0;
    end
  end

  // Request bookkeeping
  logic [TAGS-1:0] outstanding_q;
  logic [TAGS-1:0] bank_of_q;
  logic [2:0] count_q;
  logic [2:0] rd_count_q;
  logic [2:0] wr_count_q;
  logic stop_q;
  logic watch_q;
  logic cas_valid;
  logic [TAG_W-1:0] cas_tag;

  assign cas_valid = issue.slot[1].valid;
  assign cas_tag   = issue.slot[1].tag;

  // Reads queued ahead in the new read's bank
  logic [1:0] ahead_now;

  always_comb begin
    ahead_now = '0;
    for (int t = 0; t < int'(WQ_TAG_BASE); t++) begin
      if (outstanding_q[t] && bank_of_q[t] == rd_desc.bank[0]) ahead_now = ahead_now + 2'd1;
    end
  end

  // Legal descriptors: tag kinds as on the request ports, one rank, two
  // banks, no tag reused while outstanding, at most MAX_OUTSTANDING live.
  logic rd_legal;
  logic wr_legal;
  logic room;

  always_comb begin
    rd_legal = !rd_valid_in ||
        (rd_desc.kind == ((rd_desc.tag < MERGE_TAG_BASE) ? KIND_READ : KIND_MERGE) &&
         rd_desc.rank == '0 && int'(rd_desc.bank) < BANKS_FV && !outstanding_q[rd_desc.tag] &&
         !(READ_PER_BANK && ahead_now != '0));
    wr_legal = !wr_valid_in || (wr_desc.kind == KIND_WRITE && wr_desc.rank == '0 &&
        int'(wr_desc.bank) < BANKS_FV && !outstanding_q[wr_desc.tag]);
    room = !(rd_valid_in || wr_valid_in) || (!stop_q &&
        32'(count_q) + 32'(rd_valid_in) + 32'(wr_valid_in) <= MAX_OUTSTANDING &&
        32'(rd_count_q) + 32'(rd_valid_in) <= MAX_READS &&
        32'(wr_count_q) + 32'(wr_valid_in) <= MAX_WRITES);
  end

  u_rd_legal :
  assume property (@(posedge clk) !started_q || rd_legal);
  u_wr_legal :
  assume property (@(posedge clk) !started_q || wr_legal);
  u_room :
  assume property (@(posedge clk) !started_q || room);

  // Write-slot eligibility
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS_USED; s++) begin
        if (cas_valid && issue.slot[1].cmd == CMD_WR && cas_tag[1:0] == 2'(s)) begin
          eligible_q[s] <= 1'b0;
        end else if (eligible_in[s] || stop_q) begin
          eligible_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      bank_of_q <= '0;
      count_q <= '0;
      rd_count_q <= '0;
      wr_count_q <= '0;
      stop_q <= 1'b0;
    end else begin
      if (cas_valid) outstanding_q[cas_tag] <= 1'b0;
      if (rd_valid_in) begin
        outstanding_q[rd_desc.tag] <= 1'b1;
        bank_of_q[rd_desc.tag] <= rd_desc.bank[0];
      end
      if (wr_valid_in) begin
        outstanding_q[wr_desc.tag] <= 1'b1;
        bank_of_q[wr_desc.tag] <= wr_desc.bank[0];
      end
      count_q <= count_q + 3'(rd_valid_in) + 3'(wr_valid_in) - 3'(cas_valid);
      rd_count_q <= rd_count_q + 3'(rd_valid_in) - 3'(cas_valid && cas_tag < WQ_TAG_BASE);
      wr_count_q <= wr_count_q + 3'(wr_valid_in) - 3'(cas_valid && cas_tag >= WQ_TAG_BASE);
      if (stop_in) stop_q <= 1'b1;
    end
  end

  // Spied request: the descriptor fields reach the broadcast unchanged
  logic  spy_live_q;
  desc_t spy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_live_q <= 1'b0;
      spy_q <= '0;
    end else begin
      if (cas_valid && cas_tag == spy_tag) spy_live_q <= 1'b0;
      if (rd_valid_in && rd_desc.tag == spy_tag) begin
        spy_live_q <= 1'b1;
        spy_q <= rd_desc;
      end
      if (wr_valid_in && wr_desc.tag == spy_tag) begin
        spy_live_q <= 1'b1;
        spy_q <= wr_desc;
      end
    end
  end

  // The spied tag is one fixed, free value
  logic [TAG_W-1:0] spy_tag_q;

  always_ff @(posedge clk) spy_tag_q <= spy_tag;

  u_spy_fixed :
  assume property (@(posedge clk) !started_q || spy_tag == spy_tag_q);

  // Watched read
  // Any read can be watched, and its requester can be blacklisted before it
  // arrives or while it waits. Once the read has reached the blacklist age
  // limit it is not demoted, and it takes its RD within bl_bound counted
  // cycles. A cycle is not counted during recovery, or while its bank's
  // candidate waits for timing or for a command slot that a rejected
  // finalist takes. A slot that the other bank's command takes is counted
  // when the candidate was in the tree for it three cycles before. The
  // checker counts the same way.
  localparam int unsigned CMD_CYCLES = 5;
  localparam int unsigned TREE_CYCLES = 3;
  localparam int unsigned RD_AGE = int'(CFG_FV.rd_age_limit);
  localparam int unsigned BL_AGE = int'(CFG_FV.bl_age_limit);
  localparam int unsigned SETTLED = ((RD_AGE > AGE_TOP_FV) ? RD_AGE : AGE_TOP_FV) + 2;

  function automatic int unsigned bl_bound(input int unsigned ahead);
    int unsigned before_settled;
    before_settled = (SETTLED > BL_AGE) ? SETTLED - BL_AGE : 0;
    return before_settled + (CMD_CYCLES + BANKS_FV - 1) * (6 * ahead + 7);
  endfunction

  logic [TAG_W-1:0] watch_tag_q;
  logic watch_bank_q;
  logic [1:0] watch_ahead_q;
  logic [5:0] watch_age_q;
  logic [6:0] watch_counted_q;
  logic watch_start;

  assign watch_start = watch_in && !watch_q && rd_valid_in;

  bank_cand_t watch_cand;
  logic lost_row;
  logic lost_col;
  logic watch_excused;

  // Candidates in the tree, as the finalists now taken saw them
  logic [TREE_CYCLES-1:0][BANKS_FV-1:0] in_row_tree_q;
  logic [TREE_CYCLES-1:0][BANKS_FV-1:0] in_col_tree_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row_tree_q <= '0;
      in_col_tree_q <= '0;
    end else begin
      for (int b = 0; b < BANKS_FV; b++) begin
        logic present;
        present = u_sched.bank_cand[b].valid && u_sched.bank_cand[b].prio[PRIO_READY] &&
            !u_sched.kill[b] && !u_sched.pres[b];
        in_row_tree_q[0][b] <= present && is_row_cmd(u_sched.bank_cand[b].cmd);
        in_col_tree_q[0][b] <= present && is_cas_cmd(u_sched.bank_cand[b].cmd);
      end
      for (int d = 1; d < TREE_CYCLES; d++) begin
        in_row_tree_q[d] <= in_row_tree_q[d-1];
        in_col_tree_q[d] <= in_col_tree_q[d-1];
      end
    end
  end

  assign watch_cand = u_sched.bank_cand[watch_bank_q];
  assign lost_row = (issue.slot[0].valid && issue.slot[0].bank[0] != watch_bank_q &&
                     !in_row_tree_q[TREE_CYCLES-1][watch_bank_q]) ||
      cand.rejected[0][FIN_ROW] || cand.rejected[0][FIN_ALT];
  assign lost_col = (issue.slot[1].valid && issue.slot[1].bank[0] != watch_bank_q &&
                     !in_col_tree_q[TREE_CYCLES-1][watch_bank_q]) ||
      cand.rejected[0][FIN_COL];
  assign watch_excused = cfg.sched_st.recovery || (watch_cand.valid &&
      (!watch_cand.prio[PRIO_READY] || (is_cas_cmd(watch_cand.cmd) ? lost_col : lost_row)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
      watch_tag_q <= '0;
      watch_bank_q <= 1'b0;
      watch_ahead_q <= '0;
      watch_age_q <= '0;
      watch_counted_q <= '0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      watch_tag_q <= rd_desc.tag;
      watch_bank_q <= rd_desc.bank[0];
      watch_ahead_q <= ahead_now;
      watch_age_q <= '0;
      watch_counted_q <= '0;
    end else if (watch_q) begin
      if (cas_valid && cas_tag == watch_tag_q) watch_q <= 1'b0;
      if (!(&watch_age_q)) watch_age_q <= watch_age_q + 6'd1;
      if (32'(watch_age_q) >= BL_AGE && !watch_excused && !(&watch_counted_q)) begin
        watch_counted_q <= watch_counted_q + 7'd1;
      end
    end
  end

  // Drain after the input stops
  logic [6:0] stopped_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stopped_cycles_q <= '0;
    else if (stop_q && !(&stopped_cycles_q)) stopped_cycles_q <= stopped_cycles_q + 7'd1;
  end

  logic checking;
  assign checking = started_q && rst_n;

  if (!BOUND_ONLY) begin : g_tags
    a_cas_outstanding :
    assert property (@(posedge clk) !checking || !cas_valid || outstanding_q[cas_tag]);
    a_cas_kind :
    assert property (@(posedge clk) !checking || !cas_valid ||
                     ((issue.slot[1].cmd == CMD_WR) == (cas_tag >= WQ_TAG_BASE)));
    a_cas_bank :
    assert property (@(posedge clk) !checking || !cas_valid ||
                     issue.slot[1].bank == BANK_W'(bank_of_q[cas_tag]));
    a_spy_fields :
    assert property (@(posedge clk) !checking || !(cas_valid && cas_tag == spy_tag) ||
                     (spy_live_q && issue.slot[1].bank == spy_q.bank &&
                      issue.slot[1].row == spy_q.row && issue.slot[1].col == spy_q.col));
  end

  a_blacklisted_served :
  assert property (@(posedge clk) !checking || !watch_q ||
                   32'(watch_counted_q) <= bl_bound(32'(watch_ahead_q)));
  if (!BOUND_ONLY) begin : g_drain
    a_drained :
    assert property (@(posedge clk) !checking || 32'(stopped_cycles_q) < DRAIN_M || outstanding_q == '0);
  end

  // A slot lost to the other bank is counted, so the tie rule is exercised
  logic watch_lost;

  assign watch_lost = watch_q && 32'(watch_age_q) >= BL_AGE && !watch_excused &&
      watch_cand.valid && (is_cas_cmd(watch_cand.cmd) ?
      issue.slot[1].valid && issue.slot[1].bank[0] != watch_bank_q :
      issue.slot[0].valid && issue.slot[0].bank[0] != watch_bank_q);

  c_watch_lost :
  cover property (@(posedge clk) checking && watch_lost);

  // A WR issues in the write turn that an overdue read left its bank, counted
  // by the simulation run
  logic [BANKS_FV-1:0] write_turn;
  logic turn_write;

  for (genvar b = 0; b < BANKS_FV; b++) begin : g_turn
    assign write_turn[b] = u_sched.g_bank[b].u_cand.write_turn;
  end

  assign turn_write = cas_valid && issue.slot[1].cmd == CMD_WR &&
      write_turn[issue.slot[1].bank[0]];

  c_watch_served :
  cover property (@(posedge clk) checking && watch_q && cas_valid && cas_tag == watch_tag_q);
  c_drained :
  cover property (@(posedge clk) checking && stop_q && count_q == 3'd0 &&
                              stopped_cycles_q > 7'd10 && |bank_of_q);

endmodule
