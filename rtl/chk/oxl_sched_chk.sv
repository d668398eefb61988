// Checks for the scheduler
module oxl_sched_chk
  import oxl_pkg::*;
  import oxl_sched_pkg::*;
#(
    parameter int unsigned RANKS_P = RANKS,
    parameter int unsigned BANK_GROUPS_P = BANK_GROUPS,
    parameter int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    parameter int unsigned AGE_TOP_P = AGE_TOP,
    parameter int unsigned MAX_WAIT = 100000,
    parameter int unsigned BL_SERVE_BOUND = 24,
    parameter int unsigned SEEN = 8,
    localparam int unsigned RANK_BANKS = BANK_GROUPS_P * BANKS_PER_GROUP_P,
    localparam int unsigned NUM_BANKS = RANKS_P * RANK_BANKS,
    localparam int unsigned POOL = 2 ** TAG_W
) (
    input logic clk,
    input logic rst_n,

    // Rank and bank of a descriptor come in through the queue selects
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  rd_valid,
    input desc_t                 rd,
    input logic                  wr_valid,
    input desc_t                 wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [NUM_BANKS-1:0] rd_enq_bank,
    input logic  [NUM_BANKS-1:0] wr_enq_bank,

    input issue_t [    SLOTS-1:0] slot,
    input logic   [NUM_BANKS-1:0] col_issue_hit,
    input head_t  [NUM_BANKS-1:0] rd_head,
    input head_t  [NUM_BANKS-1:0] wr_head,

    input cand_t [RANKS_P-1:0][FIN_PER_RANK-1:0] fin,
    input logic  [RANKS_P-1:0][FIN_PER_RANK-1:0] issued,
    input logic  [RANKS_P-1:0][FIN_PER_RANK-1:0] rejected,

    input logic [ WQ_DEPTH-1:0] eligible,
    input logic [ WQ_DEPTH-1:0] cancel,
    input logic                 drop_valid,
    input logic [ WQ_IDX_W-1:0] drop_slot,
    input logic [NUM_BANKS-1:0] drop_bank,

    input logic [NUM_BANKS-1:0]            open,
    input logic [NUM_BANKS-1:0]            row_unknown,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] open_row,
    input logic [NUM_BANKS-1:0]            bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row,

    input logic                  drain,
    input logic                  commit_req,
    input logic                  quiet,
    input logic [REQUESTERS-1:0] blacklist,
    input logic [          15:0] bl_interval,
    input logic [     AGE_W-1:0] rd_age_limit,
    input logic [     AGE_W-1:0] bl_age_limit,

    input logic                              sched_enable,
    input logic                              recovery,
    input logic       [NUM_BANKS-1:0]        maint_pending,
    input logic       [NUM_BANKS-1:0]        act_block,
    input logic       [  RANKS_P-1:0]        maint_live,
    input logic       [          7:0]        maint_hit_limit,
    input logic       [          7:0]        row_hit_limit,
    input bank_cand_t [NUM_BANKS-1:0]        bank_cand,
    input logic       [NUM_BANKS-1:0]        kill,
    input logic       [NUM_BANKS-1:0]        pres,
    input logic       [NUM_BANKS-1:0]        bank_closing,
    input logic       [  RANKS_P-1:0]        col_hold
);

  localparam int unsigned QUEUES = 2 * NUM_BANKS;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);

  // Tag bookkeeping
  logic [POOL-1:0] queued;
  logic [POOL-1:0][QUEUE_W-1:0] tag_queue;
  logic [POOL-1:0][SEQ_W-1:0] tag_seq;
  logic [POOL-1:0][REQ_W-1:0] tag_requester;
  logic [POOL-1:0][ROW_W-1:0] tag_row;
  logic [POOL-1:0][31:0] tag_wait;
  logic [QUEUES-1:0][SEQ_W-1:0] push_count;
  logic [QUEUES-1:0][SEQ_W-1:0] pop_count;

  function automatic int unsigned onehot_index(input logic [NUM_BANKS-1:0] onehot);
    int unsigned index;
    index = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (onehot[b]) index = b;
    return index;
  endfunction

  logic cas_pop;
  logic [TAG_W-1:0] cas_tag;
  int unsigned cas_queue;
  int unsigned drop_queue;
  logic [TAG_W-1:0] drop_tag;
  int unsigned rd_queue;
  int unsigned wr_queue;

  assign cas_pop = slot[1].valid && (slot[1].cmd == CMD_RD || slot[1].cmd == CMD_WR);
  assign cas_tag = slot[1].tag;
  assign cas_queue = onehot_index(col_issue_hit) + (slot[1].cmd == CMD_WR ? NUM_BANKS : 0);
  assign drop_queue = onehot_index(drop_bank) + NUM_BANKS;
  assign drop_tag = WQ_TAG_BASE + TAG_W'(drop_slot);
  assign rd_queue = onehot_index(rd_enq_bank);
  assign wr_queue = onehot_index(wr_enq_bank) + NUM_BANKS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      push_count <= '0;
      pop_count <= '0;
      tag_wait <= '0;
    end else begin
      for (int t = 0; t < POOL; t++) tag_wait[t] <= queued[t] ? tag_wait[t] + 1 : 0;
      if (cas_pop) begin
        queued[cas_tag] <= 1'b0;
        pop_count[cas_queue] <= pop_count[cas_queue] + 1'b1;
      end
      if (drop_valid) begin
        queued[drop_tag] <= 1'b0;
        pop_count[drop_queue] <= pop_count[drop_queue] + 1'b1;
      end
      if (rd_valid) begin
        queued[rd.tag] <= 1'b1;
        tag_queue[rd.tag] <= QUEUE_W'(rd_queue);
        tag_seq[rd.tag] <= push_count[rd_queue];
        tag_requester[rd.tag] <= rd.requester;
        tag_row[rd.tag] <= rd.row;
        push_count[rd_queue] <= push_count[rd_queue] + 1'b1;
      end
      if (wr_valid) begin
        queued[wr.tag] <= 1'b1;
        tag_queue[wr.tag] <= QUEUE_W'(wr_queue);
        tag_seq[wr.tag] <= push_count[wr_queue];
        tag_requester[wr.tag] <= wr.requester;
        tag_row[wr.tag] <= wr.row;
        push_count[wr_queue] <= push_count[wr_queue] + 1'b1;
      end
    end
  end

  // Enqueue
  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !queued[rd.tag])
  else $error("read tag %0d enqueued while queued", rd.tag);

  a_wr_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !queued[wr.tag])
  else $error("write tag %0d enqueued while queued", wr.tag);

  a_rd_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (rd.kind == KIND_READ && rd.tag < MERGE_TAG_BASE) ||
                   (rd.kind == KIND_MERGE && rd.tag >= MERGE_TAG_BASE && rd.tag < WQ_TAG_BASE));

  a_wr_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr.kind == KIND_WRITE && wr.tag >= WQ_TAG_BASE);

  a_rd_bank_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $onehot(rd_enq_bank));

  a_wr_bank_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $onehot(wr_enq_bank));

  // Dequeue in FIFO order, each tag exactly once
  logic cas_head_ok;
  logic drop_head_ok;

  always_comb begin
    int unsigned b;
    b = onehot_index(col_issue_hit);
    if (slot[1].cmd == CMD_WR) begin
      cas_head_ok = wr_head[b].valid && wr_head[b].tag == cas_tag;
    end else begin
      cas_head_ok = rd_head[b].valid && rd_head[b].tag == cas_tag;
    end
    b = onehot_index(drop_bank);
    drop_head_ok = wr_head[b].valid && wr_head[b].tag == drop_tag;
  end

  a_cas_bank_known :
  assert property (@(posedge clk) disable iff (!rst_n) cas_pop |-> $onehot(col_issue_hit));

  a_cas_queued :
  assert property (@(posedge clk) disable iff (!rst_n) cas_pop |-> queued[cas_tag])
  else $error("CAS for tag %0d that is not queued", cas_tag);

  a_cas_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) cas_pop |-> cas_head_ok)
  else $error("CAS for tag %0d that is not its queue head", cas_tag);

  a_cas_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_pop |-> tag_queue[cas_tag] == QUEUE_W'(cas_queue) && tag_seq[cas_tag] == pop_count[cas_queue])
  else $error("CAS for tag %0d out of FIFO order", cas_tag);

  a_drop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> queued[drop_tag]);

  a_drop_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> drop_head_ok);

  a_drop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> tag_seq[drop_tag] == pop_count[drop_queue]);

  logic [WQ_DEPTH-1:0] cancel_last;

  always_ff @(posedge clk) cancel_last <= cancel;

  a_drop_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 drop_valid |-> cancel_last[drop_slot]);

  a_drop_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && cas_pop |-> cas_tag != drop_tag);

  // Link integrity: a head is valid exactly when its queue holds entries
  logic heads_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int q = 0; q < QUEUES; q++) begin
      logic valid;
      logic [TAG_W-1:0] tag;
      valid = (q < NUM_BANKS) ? rd_head[q].valid : wr_head[q-NUM_BANKS].valid;
      tag   = (q < NUM_BANKS) ? rd_head[q].tag : wr_head[q-NUM_BANKS].tag;
      if (valid != (push_count[q] != pop_count[q])) heads_ok = 1'b0;
      if (valid && !(queued[tag] && tag_queue[tag] == QUEUE_W'(q) &&
                     tag_seq[tag] == pop_count[q])) begin
        heads_ok = 1'b0;
      end
    end
  end

  a_heads :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok)
  else $error("queue head does not match the enqueue order");

  // A queue head is refilled from the pool in the cycle after its pop, so a
  // queue never pops in two cycles in a row.
  logic [QUEUES-1:0] pops;
  logic [QUEUES-1:0] pops_last;

  always_comb begin
    pops = '0;
    if (cas_pop) pops[cas_queue] = 1'b1;
    if (drop_valid) pops[drop_queue] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pops_last <= '0;
    else pops_last <= pops;
  end

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(pops & pops_last)))
  else $error("a queue popped in two cycles in a row");

  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    for (int t = 0; t < POOL; t++) if (tag_wait[t] >= MAX_WAIT) wait_ok = 1'b0;
  end

  a_no_request_lost :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok)
  else $error("a request has waited %0d cycles", MAX_WAIT);

  // Finalists
  logic [NUM_BANKS-1:0] fin_banks;
  logic [NUM_BANKS-1:0] fin_masking;
  logic [NUM_BANKS-1:0] fin_masking_last;
  logic fin_unique;
  logic fin_cas_queued;
  logic fin_alt_group;

  always_comb begin
    fin_banks = '0;
    fin_masking = '0;
    fin_unique = 1'b1;
    fin_cas_queued = 1'b1;
    fin_alt_group = 1'b1;
    for (int r = 0; r < RANKS_P; r++) begin
      for (int f = 0; f < FIN_PER_RANK; f++) begin
        if (fin[r][f].valid && !is_maint_cmd(fin[r][f].cmd)) begin
          for (int i = 0; i < RANK_BANKS; i++) begin
            if (fin[r][f].bank == {BG_W'(i / BANKS_PER_GROUP_P), BA_W'(i % BANKS_PER_GROUP_P)}) begin
              if (fin_banks[r*RANK_BANKS+i]) fin_unique = 1'b0;
              fin_banks[r*RANK_BANKS+i] = 1'b1;
              if (is_cas_cmd(fin[r][f].cmd) && !fin[r][f].ap) begin
                fin_masking[r*RANK_BANKS+i] = 1'b1;
              end
            end
          end
        end
        if (fin[r][f].valid && is_cas_cmd(fin[r][f].cmd) && !queued[fin[r][f].tag]) begin
          fin_cas_queued = 1'b0;
        end
      end
      if (fin[r][FIN_ROW].valid && fin[r][FIN_ALT].valid && !is_maint_cmd(
              fin[r][FIN_ROW].cmd
          ) && fin[r][FIN_ROW].bank[BANK_W-1:BA_W] == fin[r][FIN_ALT].bank[BANK_W-1:BA_W]) begin
        fin_alt_group = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fin_masking_last <= '0;
    else fin_masking_last <= fin_masking;
  end

  a_fin_unique :
  assert property (@(posedge clk) disable iff (!rst_n) fin_unique);

  // After a column finalist without auto-precharge the bank skips a cycle
  a_fin_not_masked :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(fin_banks & fin_masking_last)))
  else $error("finalist offered while its bank waits for a result");

  a_fin_cas_queued :
  assert property (@(posedge clk) disable iff (!rst_n) fin_cas_queued)
  else $error("CAS finalist for a tag that is not queued");

  a_fin_alt_group :
  assert property (@(posedge clk) disable iff (!rst_n) fin_alt_group);

  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    for (genvar f = 0; f < FIN_PER_RANK; f++) begin : g_fin
      a_resolved_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          ##1 (issued[r][f] || rejected[r][f]) == $past(
          fin[r][f].valid
      ) && !(issued[r][f] && rejected[r][f]))
      else $error("finalist %0d of rank %0d not resolved exactly once", f, r);

      if (f != FIN_ROW) begin : g_not_row
        a_maint_row_only :
        assert property (@(posedge clk) disable iff (!rst_n) !(fin[r][f].valid && is_maint_cmd(
            fin[r][f].cmd
        )));
      end

      a_fin_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          fin[r][f].valid |-> (f == FIN_COL) == is_cas_cmd(
          fin[r][f].cmd
      ));

      a_fin_rank :
      assert property (@(posedge clk) disable iff (!rst_n)
          fin[r][f].valid |-> fin[r][f].rank == RANK_W'(r));
    end
  end

  // Write slot eligibility
  // A WR finalist comes from the candidate formed two cycles before, from
  // the eligibility register of the cycle before that.
  localparam int unsigned WR_SAMPLE_AGE = 4;

  logic [WQ_DEPTH-1:0] seen_eligible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_eligible <= '0;
    end else begin
      for (int s = 0; s < WQ_DEPTH; s++) begin
        if (!queued[int'(WQ_TAG_BASE)+s]) seen_eligible[s] <= 1'b0;
        else if (eligible[s] && !cancel[s]) seen_eligible[s] <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < WQ_DEPTH; s++) begin : g_slot
    a_wr_sampled_eligible :
    assert property (@(posedge clk) disable iff (!rst_n) ##WR_SAMPLE_AGE fin_has_wr(
        fin, s
    ) |-> $past(
        eligible[s] && !cancel[s], WR_SAMPLE_AGE
    ))
    else $error("WR of slot %0d presented without an eligible sample", s);

    // A slot is only cancelled before its write has ever been eligible in
    // the scheduler, so a dropped slot has no WR in the tree
    a_cancel_never_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel[s] && queued[int'(WQ_TAG_BASE)+s] |-> !seen_eligible[s])
    else $error("slot %0d marked for cancel after it was eligible", s);
  end

  function automatic logic fin_has_wr(input cand_t [RANKS_P-1:0][FIN_PER_RANK-1:0] finalists,
                                      input logic [WQ_IDX_W-1:0] wr_slot);
    logic found;
    found = 1'b0;
    for (int r = 0; r < RANKS_P; r++) begin
      if (finalists[r][FIN_COL].valid && finalists[r][FIN_COL].cmd == CMD_WR &&
          finalists[r][FIN_COL].tag == WQ_TAG_BASE + TAG_W'(wr_slot)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Bank state copy
  // Our copy comes from the issue broadcast and timing's may lag by two
  // cycles, so an open row must show in bank_if from its third cycle on.
  logic [NUM_BANKS-1:0][1:0] open_for;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_for <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        open_for[b] <= !open[b] ? 2'd0 : (&open_for[b]) ? open_for[b] : open_for[b] + 2'd1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_open_agrees :
    assert property (@(posedge clk) disable iff (!rst_n)
        open[b] && !row_unknown[b] && open_for[b] == 2'd3 |->
        bank_open[b] && bank_row[b] == open_row[b])
    else $error("bank %0d open in the scheduler but not in bank_if", b);
  end

  // Timing commit
  logic any_fin;

  always_comb begin
    any_fin = 1'b0;
    for (int r = 0; r < RANKS_P; r++) begin
      for (int f = 0; f < FIN_PER_RANK; f++) any_fin |= fin[r][f].valid;
    end
  end

  a_quiet_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 quiet |-> commit_req || $past(
      commit_req
  ));

  a_quiet_no_fin :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !any_fin);

  a_quiet_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && commit_req |-> !slot[0].valid && !slot[1].valid);

  // Blacklist
  // A listed requester must leave the list within one interval. A write of
  // BL_INTERVAL restarts that count, because the running interval then ends
  // by the new value, earlier or later than by the old one. The service
  // bound is the one the formal harness proves: a request of a blacklisted
  // requester that is the only request queued takes its column command
  // within BL_SERVE_BOUND cycles. The harness's timing unit takes a legal
  // command within two tries, so here we leave out the cycles in which the
  // request's bank candidate waits for DRAM timing or a write waits for its
  // slot to become eligible, and every cycle with maintenance, recovery, a
  // commit or scheduling disabled.
  logic [REQUESTERS-1:0][16:0] listed_for;
  logic [REQUESTERS-1:0][16:0] listed_count;
  logic [          15:0]       bl_interval_q;
  logic                        interval_moved;

  assign interval_moved = bl_interval != bl_interval_q;

  always_comb begin
    for (int q = 0; q < REQUESTERS; q++) listed_count[q] = interval_moved ? '0 : listed_for[q];
  end

  always_ff @(posedge clk) begin
    bl_interval_q <= bl_interval;
    if (!rst_n) begin
      listed_for <= '0;
    end else begin
      for (int q = 0; q < REQUESTERS; q++) begin
        listed_for[q] <= blacklist[q] ? listed_count[q] + 1'b1 : '0;
      end
    end
  end

  for (genvar q = 0; q < REQUESTERS; q++) begin : g_requester
    a_bl_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        listed_count[q] <= {1'b0, bl_interval} + 17'd2)
    else $error("requester %0d blacklisted past one interval of %0d cycles", q, bl_interval);
  end

  logic [TAG_W-1:0] lone_tag;
  logic lone;
  logic lone_excused;
  logic [31:0] lone_for;

  always_comb begin
    int unsigned bank_index;
    lone_tag = '0;
    for (int t = 0; t < POOL; t++) if (queued[t]) lone_tag = TAG_W'(t);
    lone = $countones(queued) == 1 && blacklist[tag_requester[lone_tag]];
    bank_index = int'(tag_queue[lone_tag]) % NUM_BANKS;
    lone_excused = !sched_enable || recovery || commit_req || |maint_live || |act_block ||
        (bank_cand[bank_index].valid && !bank_cand[bank_index].prio[PRIO_READY]) ||
        (lone_tag >= WQ_TAG_BASE && !(eligible[lone_tag[WQ_IDX_W-1:0]] &&
                                      !cancel[lone_tag[WQ_IDX_W-1:0]]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lone_for <= '0;
    end else if (!lone || (cas_pop && cas_tag == lone_tag)) begin
      lone_for <= '0;
    end else if (!lone_excused) begin
      lone_for <= lone_for + 1;
    end
  end

  a_bl_served :
  assert property (@(posedge clk) disable iff (!rst_n) lone_for < BL_SERVE_BOUND)
  else $error("blacklisted request tag %0d alone and not served within %0d cycles", lone_tag,
              BL_SERVE_BOUND);

  // Blacklist age limit
  // A read of a requester listed at its arrival is demoted until it reaches
  // the blacklist age limit, and those cycles count in full. From then on it
  // takes its RD within the rest of the bound below, in cycles that are
  // counted. A cycle is not counted while
  // scheduling is disabled, in recovery or a commit, while maintenance is
  // requested in its rank or blocks its bank, or while its bank's candidate
  // waits for timing or for a command slot that a rejected finalist takes.
  // A cycle in which another bank's command takes the slot is counted when
  // the bank's candidate was in the tree for that slot three cycles before,
  // when that command was chosen, and the bound allows one such cycle per
  // other bank of the rank and command of the bank. The formal harness
  // proves the same property.
  //
  // A write of READ_AGE or BL_AGE starts the bound again for every read
  // that waits, so that a read is judged only by limits in force while it
  // waited. The counted cycles then start LIMIT_SEEN cycles after the write,
  // or at BL_AGE_LIMIT if that is later, because the registered candidate
  // shows the new limit a cycle late, as the + 2 of B allows for arrival.
  localparam int unsigned CMD_CYCLES = 5;
  localparam int unsigned TREE_CYCLES = 3;
  localparam int unsigned LIMIT_SEEN = 2;

  // B = max(BL_AGE_LIMIT, max(RD_AGE_LIMIT, top) + 2) + (N + 4)(6Q + 7), with
  // BL_AGE_LIMIT replaced by the start of the counted cycles
  function automatic int unsigned bl_bound(input int unsigned start, input int unsigned ahead,
                                           input logic [AGE_W-1:0] read_age);
    int unsigned settled;
    settled = ((32'(read_age) > AGE_TOP_P) ? 32'(read_age) : AGE_TOP_P) + 2;
    settled = (settled > start) ? settled : start;
    return settled + (CMD_CYCLES + RANK_BANKS - 1) * (6 * ahead + 7);
  endfunction

  function automatic int unsigned flat_bank(input logic [RANK_W-1:0] rank_field,
                                            input logic [BANK_W-1:0] bank_field);
    int unsigned index;
    index = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rank_field == RANK_W'(b / RANK_BANKS) &&
          bank_field == {BG_W'((b % RANK_BANKS) / BANKS_PER_GROUP_P),
                         BA_W'((b % RANK_BANKS) % BANKS_PER_GROUP_P)}) begin
        index = b;
      end
    end
    return index;
  endfunction

  // Candidates in the tree, as the finalists now on the broadcast saw them
  logic [TREE_CYCLES-1:0][NUM_BANKS-1:0] in_row_tree;
  logic [TREE_CYCLES-1:0][NUM_BANKS-1:0] in_col_tree;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row_tree <= '0;
      in_col_tree <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic present;
        present = bank_cand[b].valid && bank_cand[b].prio[PRIO_READY] && !kill[b] && !pres[b];
        in_row_tree[0][b] <= present && is_row_cmd(bank_cand[b].cmd);
        in_col_tree[0][b] <= present && is_cas_cmd(bank_cand[b].cmd);
      end
      for (int d = 1; d < TREE_CYCLES; d++) begin
        in_row_tree[d] <= in_row_tree[d-1];
        in_col_tree[d] <= in_col_tree[d-1];
      end
    end
  end

  logic row_rejected;
  logic col_rejected;
  int unsigned row_issue_bank;
  logic [NUM_BANKS-1:0] bank_excused;

  always_comb begin
    row_rejected = 1'b0;
    col_rejected = 1'b0;
    for (int r = 0; r < RANKS_P; r++) begin
      row_rejected |= rejected[r][FIN_ROW] || rejected[r][FIN_ALT];
      col_rejected |= rejected[r][FIN_COL];
    end
    row_issue_bank = flat_bank(slot[0].rank, slot[0].bank);
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic lost_row;
      logic lost_col;
      lost_row = (slot[0].valid && (is_maint_cmd(slot[0].cmd) || row_issue_bank != b) &&
                  !in_row_tree[TREE_CYCLES-1][b]) || row_rejected;
      lost_col = (slot[1].valid && !col_issue_hit[b] && !in_col_tree[TREE_CYCLES-1][b]) ||
          col_rejected;
      bank_excused[b] = !sched_enable || recovery || commit_req || maint_live[b/RANK_BANKS] ||
          maint_pending[b] || act_block[b] ||
          (col_hold[b/RANK_BANKS] && bank_cand[b].valid && is_cas_cmd(bank_cand[b].cmd)) ||
          (bank_cand[b].valid && (!bank_cand[b].prio[PRIO_READY] ||
                                  (is_cas_cmd(bank_cand[b].cmd) ? lost_col : lost_row)));
    end
  end

  logic [WQ_TAG_BASE-1:0] bl_watched;
  logic [WQ_TAG_BASE-1:0][SEQ_W-1:0] bl_ahead;
  logic [WQ_TAG_BASE-1:0][15:0] bl_counted;
  logic [WQ_TAG_BASE-1:0][31:0] bl_from;
  logic [WQ_TAG_BASE-1:0][15:0] counted_now;
  logic [WQ_TAG_BASE-1:0][31:0] from_now;
  logic [WQ_TAG_BASE-1:0][31:0] bl_start;
  logic [AGE_W-1:0] rd_age_limit_q;
  logic [AGE_W-1:0] bl_age_limit_q;
  logic age_limits_moved;

  assign age_limits_moved = rd_age_limit != rd_age_limit_q || bl_age_limit != bl_age_limit_q;

  // Counted cycles start at BL_AGE_LIMIT, or later after a limit write
  always_comb begin
    for (int t = 0; t < int'(WQ_TAG_BASE); t++) begin
      counted_now[t] = age_limits_moved ? '0 : bl_counted[t];
      from_now[t] = age_limits_moved ? tag_wait[t] + LIMIT_SEEN : bl_from[t];
      bl_start[t] = (from_now[t] > 32'(bl_age_limit)) ? from_now[t] : 32'(bl_age_limit);
    end
  end

  always_ff @(posedge clk) begin
    rd_age_limit_q <= rd_age_limit;
    bl_age_limit_q <= bl_age_limit;
    if (!rst_n) begin
      bl_watched <= '0;
      bl_ahead <= '0;
      bl_counted <= '0;
      bl_from <= '0;
    end else begin
      bl_from <= from_now;
      bl_counted <= counted_now;
      for (int t = 0; t < int'(WQ_TAG_BASE); t++) begin
        if (bl_watched[t] && tag_wait[t] >= bl_start[t] &&
            !bank_excused[int'(tag_queue[t]) % NUM_BANKS] && !(&counted_now[t])) begin
          bl_counted[t] <= counted_now[t] + 16'd1;
        end
      end
      if (cas_pop && cas_tag < WQ_TAG_BASE) bl_watched[cas_tag] <= 1'b0;
      if (rd_valid) begin
        bl_watched[rd.tag] <= blacklist[rd.requester];
        bl_ahead[rd.tag] <= push_count[rd_queue] - pop_count[rd_queue];
        bl_counted[rd.tag] <= '0;
        bl_from[rd.tag] <= '0;
      end
    end
  end

  logic bl_bound_ok;
  logic [TAG_W-1:0] bl_late_tag;

  always_comb begin
    bl_bound_ok = 1'b1;
    bl_late_tag = '0;
    for (int t = 0; t < int'(WQ_TAG_BASE); t++) begin
      if (bl_watched[t] && bl_start[t] + 32'(counted_now[t]) >
          bl_bound(bl_start[t], 32'(bl_ahead[t]), rd_age_limit)) begin
        bl_bound_ok = 1'b0;
        bl_late_tag = TAG_W'(t);
      end
    end
  end

  a_bl_age_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bl_bound_ok)
  else $error("read tag %0d of a blacklisted requester past its bound of %0d cycles from age %0d",
              bl_late_tag, bl_bound(bl_start[bl_late_tag], 32'(bl_ahead[bl_late_tag]),
                                    rd_age_limit), bl_start[bl_late_tag]);

  // Limits at candidate formation
  // A column command issues four cycles after its bank candidate was formed,
  // so it is judged by the read age and hit limits of that cycle. A limit
  // written while the command is in the tree does not apply to it.
  localparam int unsigned CAS_FORM = 4;

  logic [CAS_FORM-1:0][AGE_W-1:0] rd_age_history;
  logic [CAS_FORM-1:0][7:0] maint_hit_history;
  logic [CAS_FORM-1:0][7:0] row_hit_history;
  logic [2:0] history_for;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_age_history <= '0;
      maint_hit_history <= '0;
      row_hit_history <= '0;
      history_for <= '0;
    end else begin
      rd_age_history <= {rd_age_history[CAS_FORM-2:0], rd_age_limit};
      maint_hit_history <= {maint_hit_history[CAS_FORM-2:0], maint_hit_limit};
      row_hit_history <= {row_hit_history[CAS_FORM-2:0], row_hit_limit};
      if (history_for <= 3'(CAS_FORM)) history_for <= history_for + 3'd1;
    end
  end

  logic [AGE_W-1:0] formed_rd_age;
  logic [7:0] formed_maint_hit;
  logic [7:0] formed_row_hit;

  assign formed_rd_age = rd_age_history[CAS_FORM-1];
  assign formed_maint_hit = maint_hit_history[CAS_FORM-1];
  assign formed_row_hit = row_hit_history[CAS_FORM-1];

  // Maintenance hit limit
  // Once ACTs to a bank are blocked, its open row takes at most MAINT_HIT
  // further column commands, or one when MAINT_HIT is 0.
  logic [NUM_BANKS-1:0][7:0] blocked_cas;
  logic [7:0] blocked_cap;

  assign blocked_cap = (formed_maint_hit == '0) ? 8'd1 : formed_maint_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_cas <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!(maint_pending[b] || act_block[b])) blocked_cas[b] <= '0;
        else if (cas_pop && col_issue_hit[b] && !(&blocked_cas[b]))
          blocked_cas[b] <= blocked_cas[b] + 8'd1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_blocked
    a_maint_hits :
    assert property (@(posedge clk) disable iff (!rst_n)
        history_for > 3'(CAS_FORM) && cas_pop && col_issue_hit[b] &&
        (maint_pending[b] || act_block[b]) |-> blocked_cas[b] < blocked_cap)
    else $error("bank %0d took more than %0d column commands with ACTs blocked", b, blocked_cap);
  end

  // Row-hit limit
  // While a request that misses the open row has been queued for SEEN cycles,
  // so every command chosen since has seen it, a column command to the bank
  // is at most the ROW_HIT-th since the ACT, or the first when ROW_HIT is 0.
  logic [NUM_BANKS-1:0][ROW_W-1:0] act_row;
  logic [NUM_BANKS-1:0][7:0] row_cas;
  logic [NUM_BANKS-1:0] miss_queued;
  logic [NUM_BANKS-1:0][3:0] miss_for;
  logic [7:0] row_cap;
  logic [NUM_BANKS-1:0] act_hit;

  assign row_cap = (formed_row_hit == '0) ? 8'd1 : formed_row_hit;

  always_comb begin
    act_hit = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (slot[0].valid && slot[0].cmd == CMD_ACT && slot[0].rank == RANK_W'(b / RANK_BANKS) &&
          slot[0].bank == {BG_W'((b % RANK_BANKS) / BANKS_PER_GROUP_P),
                           BA_W'((b % RANK_BANKS) % BANKS_PER_GROUP_P)}) begin
        act_hit[b] = 1'b1;
      end
    end
    miss_queued = '0;
    for (int t = 0; t < POOL; t++) begin
      int unsigned bank_index;
      bank_index = int'(tag_queue[t]) % NUM_BANKS;
      if (queued[t] && tag_row[t] != act_row[bank_index]) miss_queued[bank_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_row <= '0;
      row_cas <= '0;
      miss_for <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act_hit[b]) begin
          act_row[b] <= slot[0].row;
          row_cas[b] <= '0;
        end else if (cas_pop && col_issue_hit[b] && !(&row_cas[b])) begin
          row_cas[b] <= row_cas[b] + 8'd1;
        end
        if (!miss_queued[b] || act_hit[b]) miss_for[b] <= '0;
        else if (!(&miss_for[b])) miss_for[b] <= miss_for[b] + 4'd1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_row_hit
    a_row_hits :
    assert property (@(posedge clk) disable iff (!rst_n)
        history_for > 3'(CAS_FORM) && cas_pop && col_issue_hit[b] && miss_for[b] >= 4'(SEEN) |->
        row_cas[b] < row_cap)
    else $error("bank %0d took column command %0d of its row with a miss queued, limit %0d",
                b, row_cas[b] + 8'd1, row_cap);
  end

  // Other kind only when the preferred kind is absent
  // A column command issues four cycles after its bank candidate was formed,
  // and the candidate sees the presence of each kind from the cycle before.
  // So a WR formed in read mode needs its rank without a queued read five
  // cycles before the broadcast, and a RD of an AXI read formed in a drain
  // needs every bank without an eligible write at its head then. Merge reads
  // go in both modes, and so does a read past the read age limit in force
  // when its candidate was formed.
  logic [RANKS_P-1:0] rank_read_queued;
  logic eligible_write_head;

  always_comb begin
    rank_read_queued = '0;
    eligible_write_head = 1'b0;
    for (int t = 0; t < POOL; t++) begin
      if (queued[t] && int'(tag_queue[t]) < NUM_BANKS) begin
        rank_read_queued[int'(tag_queue[t]) / RANK_BANKS] = 1'b1;
      end
    end
    for (int s = 0; s < WQ_DEPTH; s++) begin
      int unsigned t;
      t = int'(WQ_TAG_BASE) + s;
      if (queued[t] && tag_seq[t] == pop_count[tag_queue[t]] && eligible[s] && !cancel[s]) begin
        eligible_write_head = 1'b1;
      end
    end
  end

  logic [CAS_FORM:0][RANKS_P-1:0] read_history;
  logic [CAS_FORM:0] write_history;
  logic [CAS_FORM-1:0] drain_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_history <= '0;
      write_history <= '0;
      drain_history <= '0;
    end else begin
      read_history <= {read_history[CAS_FORM-1:0], rank_read_queued};
      write_history <= {write_history[CAS_FORM-1:0], eligible_write_head};
      drain_history <= {drain_history[CAS_FORM-2:0], drain};
    end
  end

  a_wr_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_for > 3'(CAS_FORM) && cas_pop && slot[1].cmd == CMD_WR &&
      !drain_history[CAS_FORM-1] |-> !read_history[CAS_FORM][slot[1].rank])
  else $error("WR tag %0d in read mode while a read was queued for rank %0d", cas_tag, slot[1].rank);

  a_rd_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_for > 3'(CAS_FORM) && cas_pop && slot[1].cmd == CMD_RD &&
      cas_tag < MERGE_TAG_BASE && drain_history[CAS_FORM-1] &&
      tag_wait[cas_tag] <= 32'(formed_rd_age) |-> !write_history[CAS_FORM])
  else $error("RD tag %0d in a drain while an eligible write waited at its head", cas_tag);

  // Scheduling disabled: no request command issues once the chosen ones are out
  logic [2:0] disabled_for;

  always_ff @(posedge clk) begin
    if (!rst_n) disabled_for <= '0;
    else if (sched_enable) disabled_for <= '0;
    else if (!(&disabled_for)) disabled_for <= disabled_for + 3'd1;
  end

  // Closing hold
  // From the cycle after a rank first has a closing command in a bank
  // candidate register, the other rank puts at most one column command on
  // the PHY before this rank's next one. The count starts again after each
  // column command of the rank and whenever the rank has had no closing
  // command for two cycles.
  logic [RANKS_P-1:0] closing_rank;
  logic [RANKS_P-1:0] closing_last;
  logic [RANKS_P-1:0] closing_held;
  logic [RANKS_P-1:0] closing_seen;
  logic [RANKS_P-1:0][1:0] other_cas;

  always_comb begin
    closing_rank = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_closing[b]) closing_rank[b/RANK_BANKS] = 1'b1;
    end
    closing_held = closing_rank | closing_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_cas <= '0;
      closing_last <= '0;
      closing_seen <= '0;
    end else begin
      closing_last <= closing_rank;
      closing_seen <= closing_held;
      for (int r = 0; r < RANKS_P; r++) begin
        if (!closing_held[r] || (cas_pop && slot[1].rank == RANK_W'(r))) begin
          other_cas[r] <= '0;
        end else if (cas_pop && closing_seen[r] && !(&other_cas[r])) begin
          other_cas[r] <= other_cas[r] + 2'd1;
        end
      end
    end
  end

  for (genvar r = 0; r < RANKS_P; r++) begin : g_closing
    a_closing_hold :
    assert property (@(posedge clk) disable iff (!rst_n) other_cas[r] <= 2'd1)
    else $error("rank %0d has a closing command and the other rank issued two column commands",
                r);
  end

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      disabled_for == 3'd7 |-> !cas_pop && !(slot[0].valid && slot[0].cmd == CMD_ACT))
  else $error("ACT, RD or WR issued with scheduling disabled");

endmodule

bind oxl_sched oxl_sched_chk #(
    .RANKS_P          (RANKS_P),
    .BANK_GROUPS_P    (BANK_GROUPS_P),
    .BANKS_PER_GROUP_P(BANKS_PER_GROUP_P),
    .AGE_TOP_P        (AGE_TOP_P)
) u_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (desc.rd_valid),
    .rd           (desc.rd),
    .wr_valid     (desc.wr_valid),
    .wr           (desc.wr),
    .rd_enq_bank  (rd_enq_bank),
    .wr_enq_bank  (wr_enq_bank),
    .slot         (issue.slot),
    .col_issue_hit(col_issue_hit),
    .rd_head      (rd_head),
    .wr_head      (wr_head),
    .fin          (fin),
    .issued       (cand.issued),
    .rejected     (cand.rejected),
    .eligible     (wq.eligible),
    .cancel       (wq.cancel),
    .drop_valid   (drop_valid_q),
    .drop_slot    (drop_slot_q),
    .drop_bank    (drop_bank_q),
    .open         (open),
    .row_unknown  (row_unknown),
    .open_row     (open_row),
    .bank_open    (bank.open),
    .bank_row     (bank.row),
    .drain        (drain),
    .commit_req   (cfg.commit_req),
    .quiet        (quiet_q),
    .blacklist      (blacklist_active),
    .bl_interval    (cfg.cfg.bl_interval),
    .rd_age_limit   (cfg.cfg.rd_age_limit),
    .bl_age_limit   (cfg.cfg.bl_age_limit),
    .sched_enable   (cfg.cfg.sched_enable),
    .recovery       (cfg.sched_st.recovery),
    .maint_pending  (maint_pending),
    .act_block      (maint.act_block),
    .maint_live     (maint_live),
    .maint_hit_limit(cfg.cfg.maint_hit_limit),
    .row_hit_limit  (cfg.cfg.row_hit_limit),
    .bank_cand      (bank_cand),
    .kill           (kill),
    .pres           (pres),
    .bank_closing   (bank_closing),
    .col_hold       (col_hold)
);
