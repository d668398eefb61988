// Hammer management unit testbench: sampler, frequent-row table, DRFM queue, RAA
// and the whole refresh unit
module oxl_refresh_tb;
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;

  localparam int unsigned TB_BANKS = RANKS * BANKS_PER_RANK;
  localparam int unsigned TB_ENTRIES = 16;
  localparam int unsigned TB_COUNT_MAX = 4095;
  localparam int unsigned TB_QUEUE_DEPTH = 4;
  localparam int unsigned POST_LATENCY = 2;
  localparam int unsigned IDX_W_TB = $clog2(BANKS_PER_RANK);

  // Sampler polynomials, typed in from Table A-1 of the pseudorandom code
  // generation thesis (Appendix A, degree 32)
  localparam logic [32:0] REF_POLY_A = 33'o40020000007;
  localparam logic [32:0] REF_POLY_B = 33'o40460216667;
  localparam logic [31:0] REF_SEED_FIXED = 32'h0000_0001;

  // Clock and reset
  logic        clk;
  logic        rst_n;
  longint      cycle;
  string       test_name;
  int          errors;
  int unsigned seed;
  longint      checks;
  longint      watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string why);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s (cycle %0d)", test_name, why, cycle);
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $display("FAIL %s: cycle watchdog at %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // Stimulus
  logic [      31:0] seed_a;
  logic [      31:0] seed_b;
  logic              seed_a_load;
  logic              seed_b_load;
  logic              sampler_enable;
  logic [      15:0] sampler_prob;
  logic              act_valid;
  logic [RANK_W-1:0] act_rank;
  logic [BANK_W-1:0] act_bank;
  logic [ ROW_W-1:0] act_row;
  logic              window_tick;
  logic              drfm_enable;
  logic [      11:0] threshold;
  logic [      15:0] window;

  // DUT outputs
  logic              sample;
  logic [      31:0] gold;
  logic              seed_a_zero;
  logic              seed_b_zero;
  logic              post_valid;
  logic [RANK_W-1:0] post_rank;
  logic [BANK_W-1:0] post_bank;
  logic [ ROW_W-1:0] post_row;

  oxl_refresh_sampler u_sampler (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed_a     (seed_a),
      .seed_b     (seed_b),
      .seed_a_load(seed_a_load),
      .seed_b_load(seed_b_load),
      .enable     (sampler_enable),
      .prob       (sampler_prob),
      .act        (act_valid),
      .sample     (sample),
      .gold       (gold),
      .seed_a_zero(seed_a_zero),
      .seed_b_zero(seed_b_zero)
  );

  oxl_refresh_frt u_frt (
      .clk        (clk),
      .rst_n      (rst_n),
      .act_valid  (act_valid),
      .act_rank   (act_rank),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .act_sample (sample),
      .window_tick(window_tick),
      .drfm_enable(drfm_enable),
      .threshold  (threshold),
      .window     (window),
      .post_valid (post_valid),
      .post_rank  (post_rank),
      .post_bank  (post_bank),
      .post_row   (post_row)
  );

  // DRFM queue, driven on its own
  logic              q_push;
  logic [BANK_W-1:0] q_push_bank;
  logic [ ROW_W-1:0] q_push_row;
  logic              q_pop;
  logic              q_head_valid;
  logic [BANK_W-1:0] q_head_bank;
  logic [ ROW_W-1:0] q_head_row;
  logic              q_full;
  logic              q_drop;

  oxl_refresh_drfmq #(
      .DEPTH(TB_QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (q_push),
      .push_bank (q_push_bank),
      .push_row  (q_push_row),
      .pop       (q_pop),
      .head_valid(q_head_valid),
      .head_bank (q_head_bank),
      .head_row  (q_head_row),
      .full      (q_full),
      .drop      (q_drop)
  );

  // RAA counters of rank 0
  logic                      ref_all;
  logic                      ref_set;
  logic [               1:0] ref_set_index;
  logic                      rfm_enable;
  logic [               7:0] raaimt;
  logic [               9:0] raammt;
  logic                      rfm_done;
  logic                      rfm_valid;
  logic                      rfm_urgent;
  logic [               1:0] rfm_set;
  logic [BANKS_PER_RANK-1:0] act_block;

  oxl_refresh_raa u_raa (
      .clk              (clk),
      .rst_n            (rst_n),
      .act              (act_valid && act_rank == '0),
      .act_index        (IDX_W_TB'(act_bank)),
      .refresh_all      (ref_all),
      .refresh_set      (ref_set),
      .refresh_set_index(ref_set_index),
      .rfm_enable       (rfm_enable),
      .raaimt           (raaimt),
      .raammt           (raammt),
      .rfm_done         (rfm_done),
      .rfm_valid        (rfm_valid),
      .rfm_urgent       (rfm_urgent),
      .rfm_set          (rfm_set),
      .act_block        (act_block)
  );

  // Whole refresh unit with a scheduler stand-in on its ports
  logic u_phy_init_done;

  oxl_maint_if u_maint_if ();
  oxl_issue_if u_issue_if ();
  oxl_cfg_if u_cfg_if ();

  oxl_refresh u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(u_phy_init_done),
      .maint        (u_maint_if.refresh),
      .issue        (u_issue_if.rx),
      .cfg          (u_cfg_if.refresh)
  );

  assign u_issue_if.slot[1] = '0;

  task automatic unit_config();
    cfg_t    c;
    timing_t t;
    c                   = '0;
    c.ref_enable        = 1'b1;
    c.ref_postpone      = 4'd4;
    c.rfm_enable        = 1'b1;
    c.raaimt            = 8'd16;
    c.raammt            = 10'd40;
    c.drfm_enable       = 1'b1;
    c.drfm_threshold    = 12'd20;
    c.frt_window        = 16'd4;
    c.sampler_enable    = 1'b1;
    c.sampler_prob      = 16'd1500;
    c.seed_a            = 32'h0000_0001;
    c.seed_b            = 32'h0000_0001;
    t                   = TIMING_DEFAULT;
    t.refi              = 16'd800;
    u_cfg_if.cfg        = c;
    u_cfg_if.tim        = t;
    u_cfg_if.pulse      = '0;
    u_cfg_if.commit_req = 1'b0;
    u_phy_init_done     = 1'b0;
    u_issue_if.slot[0]  = '0;
  endtask

  function automatic bit covers(maint_t request, int unsigned bank);
    unique case (request.cmd)
      CMD_REFAB: return 1'b1;
      CMD_REFSB, CMD_RFM: return (bank % BANKS_PER_GROUP) == (request.bank % BANKS_PER_GROUP);
      CMD_DRFM: return bank == request.bank;
      default: return 1'b0;
    endcase
  endfunction

  function automatic int unsigned rank_of_priority(maint_level_e level, cmd_e cmd);
    // Lower is first: urgent REF, RFM, DRFM, then pending RFM, DRFM, REF
    int unsigned base;
    base = (level == MAINT_URGENT) ? 0 : 3;
    unique case (cmd)
      CMD_REFAB, CMD_REFSB: return (level == MAINT_URGENT) ? 0 : 5;
      CMD_RFM: return base + 1;
      default: return base + 2;
    endcase
  endfunction

  // Random ACTs around maintenance that the stand-in issues after a random
  // wait, with a hammered bank in each rank
  task automatic test_unit_maint();
    longint      last_act    [RANKS] [BANKS_PER_RANK];
    int unsigned wait_left   [RANKS];
    int unsigned issued_rfm;
    int unsigned issued_drfm;
    int unsigned issued_ref;
    longint      accepted;
    longint      dropped;
    int unsigned side;
    bit          quiet;
    maint_t      shown_q     [RANKS];
    unit_config();
    foreach (last_act[r, b]) last_act[r][b] = -100;
    foreach (wait_left[r]) wait_left[r] = 0;
    foreach (shown_q[r]) shown_q[r] = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
    issued_rfm  = 0;
    issued_drfm = 0;
    issued_ref  = 0;
    accepted    = 0;
    dropped     = 0;
    side        = 0;
    quiet       = 1'b0;
    repeat (20) @(negedge clk);
    u_phy_init_done = 1'b1;
    for (int i = 0; i < 120_000; i++) begin
      issue_t cmd;
      @(negedge clk);
      quiet = (i >= 110_000);

      // What the unit posts this cycle
      for (int r = 0; r < RANKS; r++) begin
        maint_t shown;
        shown = u_maint_if.req[r];
        // A request taken by a free rank is its best source at that moment
        if (shown_q[r].level == MAINT_IDLE && shown.level != MAINT_IDLE) begin
          maint_t sources[3];
          sources[0] = u_unit.ref_req[r];
          sources[1] = u_unit.rfm_req[r];
          sources[2] = u_unit.drfm_req[r];
          foreach (sources[s]) begin
            if (sources[s].level != MAINT_IDLE && rank_of_priority(
                    sources[s].level, sources[s].cmd
                ) < rank_of_priority(
                    shown.level, shown.cmd
                )) begin
              fail($sformatf(
                   "rank %0d took %s while %s was waiting",
                   r,
                   shown.cmd.name(),
                   sources[s].cmd.name()
                   ));
            end
          end
        end
        if (shown.level == MAINT_PENDING && shown.cmd inside {CMD_RFM, CMD_DRFM} &&
            u_unit.ref_req[r].level == MAINT_URGENT) begin
          fail($sformatf("rank %0d keeps a pending %s under an urgent refresh", r, shown.cmd.name()
               ));
        end
        // A slow phase holds pending requests long enough for refreshes to
        // turn urgent behind them
        if (shown.level != MAINT_IDLE && shown_q[r].level == MAINT_IDLE) begin
          wait_left[r] =
              rand_below(shown.level == MAINT_URGENT ? 4 : (i >= 40_000 && i < 60_000) ? 1500 : 40);
        end
        if (shown.level == MAINT_URGENT && wait_left[r] > 4) wait_left[r] = rand_below(4);
        shown_q[r] = shown;
      end

      // Slot 0: a due maintenance command first, else an ACT
      cmd = '0;
      for (int r = 0; r < RANKS; r++) begin
        if (!cmd.valid && shown_q[r].level != MAINT_IDLE) begin
          if (wait_left[r] == 0) begin
            cmd.valid = 1'b1;
            cmd.cmd   = shown_q[r].cmd;
            cmd.rank  = RANK_W'(r);
            cmd.bank  = shown_q[r].bank;
            cmd.row   = shown_q[r].row;
          end else begin
            wait_left[r]--;
          end
        end
      end
      if (!cmd.valid && !quiet && rand_below(100) < 70) begin
        int unsigned r;
        int unsigned b;
        r = rand_below(RANKS);
        b = (rand_below(100) < 40) ? 3 : rand_below(BANKS_PER_RANK);
        if (!u_maint_if.act_block[r*BANKS_PER_RANK+b] && !(shown_q[r].level != MAINT_IDLE && covers(
                shown_q[r], b
            )) && cycle - last_act[r][b] >= 3) begin
          cmd.valid      = 1'b1;
          cmd.cmd        = CMD_ACT;
          cmd.rank       = RANK_W'(r);
          cmd.bank       = BANK_W'(b);
          cmd.row        = (b == 3) ? ROW_W'(500 + 2 * side) : ROW_W'(rand_below(65536));
          side           = (side + 1) % 3;
          last_act[r][b] = cycle;
        end
      end
      if (cmd.valid && cmd.cmd == CMD_ACT &&
          u_maint_if.act_block[cmd.rank*BANKS_PER_RANK+cmd.bank]) begin
        fail("stand-in sent an ACT to a blocked bank");
      end
      u_issue_if.slot[0] = cmd;
      // The next request of that rank is a fresh one and gets its own wait
      if (cmd.valid && cmd.cmd != CMD_ACT)
        shown_q[cmd.rank] = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
      if (cmd.valid) begin
        unique case (cmd.cmd)
          CMD_RFM: issued_rfm++;
          CMD_DRFM: issued_drfm++;
          CMD_REFAB, CMD_REFSB: issued_ref++;
          default: ;
        endcase
      end

      #1;
      accepted += u_unit.g_rank[0].u_drfmq.accept + u_unit.g_rank[1].u_drfmq.accept;
      dropped += u_unit.g_rank[0].u_drfmq.drop + u_unit.g_rank[1].u_drfmq.drop;
      checks++;
    end

    @(negedge clk);
    u_issue_if.slot[0] = '0;
    #1;
    if (u_cfg_if.refresh_st.rfm_count != 16'(issued_rfm)) fail("RFM counter differs");
    if (u_cfg_if.refresh_st.drfm_count != 16'(issued_drfm)) fail("DRFM counter differs");
    if (accepted != issued_drfm) begin
      fail($sformatf("%0d DRFM posts queued, %0d issued after the drain", accepted, issued_drfm));
    end
    if (u_unit.g_rank[0].u_drfmq.head_valid || u_unit.g_rank[1].u_drfmq.head_valid) begin
      fail("DRFM queue not drained");
    end
    $display("RESULT unit_maint: %0d refreshes, %0d RFM, %0d DRFM, %0d DRFM posts dropped",
             issued_ref, issued_rfm, issued_drfm, dropped);
    if (issued_rfm == 0 || issued_drfm == 0) fail("no RFM or no DRFM issued");
  endtask

  // Row-hammer accounting of the interface specification, kept per rank,
  // bank and row, against ACTs paced at tRC per bank and tRRD_S per rank
  int unsigned victim[int unsigned];
  int unsigned since_rfm[int unsigned];
  int unsigned refab_seen_count[RANKS];
  int unsigned refsb_seen_count[RANKS][BANKS_PER_GROUP];
  int unsigned victim_max;

  function automatic int unsigned row_key(int unsigned rank, int unsigned bank, int unsigned row);
    return (rank * BANKS_PER_RANK + bank) * 65536 + row;
  endfunction

  function automatic void victim_clear(int unsigned rank, int unsigned bank, int row);
    if (row >= 0 && row < 65536) victim.delete(row_key(rank, bank, row));
  endfunction

  function automatic void oracle_command(issue_t cmd);
    int unsigned rank;
    int unsigned first;
    rank = cmd.rank;
    unique case (cmd.cmd)
      CMD_ACT: begin
        int unsigned key;
        for (int side = -1; side <= 1; side += 2) begin
          int neighbour;
          neighbour = int'(cmd.row) + side;
          if (neighbour >= 0 && neighbour < 65536) begin
            key = row_key(rank, cmd.bank, neighbour);
            victim[key] = victim.exists(key) ? victim[key] + 1 : 1;
            if (victim[key] > victim_max) victim_max = victim[key];
          end
        end
        key = row_key(rank, cmd.bank, cmd.row);
        since_rfm[key] = since_rfm.exists(key) ? since_rfm[key] + 1 : 1;
      end
      CMD_REFAB: begin
        first = 8 * (refab_seen_count[rank] % 8192);
        refab_seen_count[rank]++;
        for (int b = 0; b < BANKS_PER_RANK; b++) begin
          for (int row = 0; row < 8; row++) victim_clear(rank, b, first + row);
        end
      end
      CMD_REFSB: begin
        int unsigned set;
        set   = cmd.bank % BANKS_PER_GROUP;
        first = 8 * (refsb_seen_count[rank][set] % 8192);
        refsb_seen_count[rank][set]++;
        for (int b = set; b < BANKS_PER_RANK; b += BANKS_PER_GROUP) begin
          for (int row = 0; row < 8; row++) victim_clear(rank, b, first + row);
        end
      end
      CMD_DRFM: begin
        victim_clear(rank, cmd.bank, int'(cmd.row) - 1);
        victim_clear(rank, cmd.bank, int'(cmd.row) + 1);
      end
      CMD_RFM: begin
        int unsigned key;
        int unsigned best_row  [BANKS_PER_RANK];
        int unsigned best_count[BANKS_PER_RANK];
        int unsigned seen      [             $];
        foreach (best_count[b]) best_count[b] = 0;
        // Keys run in row order within a bank, so the lower row wins a tie
        if (since_rfm.first(key)) begin
          do begin
            int unsigned flat;
            int unsigned b;
            flat = key / 65536;
            b    = flat % BANKS_PER_RANK;
            if (flat / BANKS_PER_RANK == rank && b % BANKS_PER_GROUP == cmd.bank % BANKS_PER_GROUP)
            begin
              if (since_rfm[key] > best_count[b]) begin
                best_count[b] = since_rfm[key];
                best_row[b]   = key % 65536;
              end
              seen.push_back(key);
            end
          end while (since_rfm.next(
              key
          ));
        end
        foreach (seen[i]) since_rfm.delete(seen[i]);
        for (int b = 0; b < BANKS_PER_RANK; b++) begin
          if (best_count[b] > 0) begin
            victim_clear(rank, b, int'(best_row[b]) - 1);
            victim_clear(rank, b, int'(best_row[b]) + 1);
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Reset-value settings, a stand-in that paces ACTs by tRC, tRRD_S, tRFC,
  // tRFM and tDRFM, and hammered rows in bank 3 of each rank: double-sided in
  // the first half, eight-sided in the second
  task automatic test_unit_hammer();
    longint      busy_until     [RANKS] [BANKS_PER_RANK];
    longint      rank_next      [RANKS];
    int unsigned side           [RANKS];
    int unsigned wait_left      [RANKS];
    maint_t      shown_q        [RANKS];
    int unsigned first_half_max;
    int unsigned sides;
    cfg_t        c;
    int          setting;
    unit_config();
    c                = u_cfg_if.cfg;
    c.raaimt         = 8'd64;
    c.raammt         = 10'd192;
    c.drfm_threshold = 12'd512;
    c.frt_window     = 16'd4;
    c.sampler_prob   = 16'd64;
    // Other settings can be tried from the command line
    if ($value$plusargs("THRESHOLD=%d", setting)) c.drfm_threshold = 12'(setting);
    if ($value$plusargs("WINDOW=%d", setting)) c.frt_window = 16'(setting);
    u_cfg_if.cfg = c;
    u_cfg_if.tim = TIMING_DEFAULT;
    foreach (busy_until[r, b]) busy_until[r][b] = 0;
    foreach (rank_next[r]) rank_next[r] = 0;
    foreach (side[r]) side[r] = 0;
    foreach (wait_left[r]) wait_left[r] = 0;
    foreach (shown_q[r]) shown_q[r] = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
    victim_max = 0;
    first_half_max = 0;
    repeat (20) @(negedge clk);
    u_phy_init_done = 1'b1;
    for (int i = 0; i < 600_000; i++) begin
      issue_t cmd;
      @(negedge clk);
      if (i == 300_000) begin
        first_half_max = victim_max;
        victim_max = 0;
        victim.delete();
      end
      sides = (i < 300_000) ? 2 : 8;
      for (int r = 0; r < RANKS; r++) begin
        if (u_maint_if.req[r].level != MAINT_IDLE && shown_q[r].level == MAINT_IDLE) begin
          wait_left[r] = rand_below(4);
        end
        shown_q[r] = u_maint_if.req[r];
      end

      cmd = '0;
      for (int r = 0; r < RANKS; r++) begin
        if (!cmd.valid && shown_q[r].level != MAINT_IDLE) begin
          if (wait_left[r] == 0) begin
            cmd.valid = 1'b1;
            cmd.cmd   = shown_q[r].cmd;
            cmd.rank  = RANK_W'(r);
            cmd.bank  = shown_q[r].bank;
            cmd.row   = shown_q[r].row;
          end else begin
            wait_left[r]--;
          end
        end
      end
      if (!cmd.valid) begin
        int unsigned r;
        int unsigned b;
        r = rand_below(RANKS);
        b = (rand_below(100) < 50) ? 3 : rand_below(BANKS_PER_RANK);
        if (!u_maint_if.act_block[r*BANKS_PER_RANK+b] && !(shown_q[r].level != MAINT_IDLE && covers(
                shown_q[r], b
            )) && cycle >= busy_until[r][b] && cycle >= rank_next[r]) begin
          cmd.valid = 1'b1;
          cmd.cmd   = CMD_ACT;
          cmd.rank  = RANK_W'(r);
          cmd.bank  = BANK_W'(b);
          if (b == 3) begin
            cmd.row = ROW_W'(40_000 + 2 * (side[r] % sides));
            side[r]++;
          end else begin
            cmd.row = ROW_W'(rand_below(65536));
          end
          busy_until[r][b] = cycle + TIMING_DEFAULT.rc / NCK_PER_CYCLE + 1;
          rank_next[r] = cycle + TIMING_DEFAULT.rrd_s / NCK_PER_CYCLE;
        end
      end

      // Maintenance takes its banks out for its own time
      if (cmd.valid && cmd.cmd != CMD_ACT) begin
        int unsigned span;
        unique case (cmd.cmd)
          CMD_REFAB: span = TIMING_DEFAULT.rfc / NCK_PER_CYCLE + 1;
          CMD_REFSB: span = TIMING_DEFAULT.rfcsb / NCK_PER_CYCLE + 1;
          CMD_RFM:   span = TIMING_DEFAULT.rfm / NCK_PER_CYCLE + 1;
          default:   span = TIMING_DEFAULT.drfm / NCK_PER_CYCLE + 1;
        endcase
        for (int b = 0; b < BANKS_PER_RANK; b++) begin
          if (covers(cmd_as_request(cmd), b)) busy_until[cmd.rank][b] = cycle + span;
        end
        shown_q[cmd.rank] = '{level: MAINT_IDLE, cmd: CMD_NOP, bank: '0, row: '0};
      end
      u_issue_if.slot[0] = cmd;
      if (cmd.valid) oracle_command(cmd);
      checks++;
    end
    @(negedge clk);
    u_issue_if.slot[0] = '0;
    $display(
        "RESULT unit_hammer: highest victim count %0d double-sided, %0d eight-sided, threshold %0d",
        first_half_max, victim_max, c.drfm_threshold);
    if (first_half_max >= c.drfm_threshold) fail("double-sided victim reached the DRFM threshold");
    if (victim_max >= c.drfm_threshold) fail("eight-sided victim reached the DRFM threshold");
  endtask

  function automatic maint_t cmd_as_request(issue_t cmd);
    return '{level: MAINT_PENDING, cmd: cmd.cmd, bank: cmd.bank, row: cmd.row};
  endfunction

  // Reference LFSRs, stepped from the polynomials as written
  logic [31:0] model_a;
  logic [31:0] model_b;
  logic        model_a_zero;
  logic        model_b_zero;

  function automatic logic [31:0] lfsr_step(logic [31:0] state, logic [32:0] poly);
    logic feedback;
    feedback = 1'b0;
    for (int i = 0; i < 32; i++) begin
      if (poly[i]) feedback ^= state[i];
    end
    return {feedback, state[31:1]};
  endfunction

  // Reference Misra-Gries table, one ACT at a time
  bit          m_valid    [TB_BANKS]     [TB_ENTRIES];
  int unsigned m_row      [TB_BANKS]     [TB_ENTRIES];
  int unsigned m_count    [TB_BANKS]     [TB_ENTRIES];
  int unsigned m_spill    [TB_BANKS];
  int unsigned m_ticks;

  // True ACT counts since the row's last post or the last clear
  int unsigned truth      [int unsigned];
  int unsigned window_acts[TB_BANKS];

  function automatic void model_clear();
    for (int b = 0; b < TB_BANKS; b++) begin
      m_spill[b] = 0;
      window_acts[b] = 0;
      for (int i = 0; i < TB_ENTRIES; i++) begin
        m_valid[b][i] = 1'b0;
        m_row[b][i]   = 0;
        m_count[b][i] = 0;
      end
    end
    truth.delete();
  endfunction

  function automatic int unsigned sat_inc(int unsigned value);
    return (value >= TB_COUNT_MAX) ? TB_COUNT_MAX : value + 1;
  endfunction

  // Returns whether the ACT posts a DRFM
  function automatic bit model_act(int unsigned bank, int unsigned row, bit sampled);
    int found;
    bit post;
    int unsigned value;
    found = -1;
    post  = 1'b0;
    for (int i = 0; i < TB_ENTRIES; i++) begin
      if (found < 0 && m_valid[bank][i] && m_row[bank][i] == row) found = i;
    end
    if (found >= 0) begin
      value = sat_inc(m_count[bank][found]);
    end else begin
      for (int i = 0; i < TB_ENTRIES; i++) begin
        if (found < 0 && (!m_valid[bank][i] || m_count[bank][i] <= m_spill[bank])) found = i;
      end
      if (found >= 0) begin
        m_valid[bank][found] = 1'b1;
        m_row[bank][found]   = row;
        value                = sat_inc(m_spill[bank]);
      end
    end
    if (found >= 0) begin
      if (drfm_enable && value >= threshold) begin
        post  = 1'b1;
        value = m_spill[bank];
      end
      m_count[bank][found] = value;
    end else begin
      m_spill[bank] = sat_inc(m_spill[bank]);
    end
    return post || (drfm_enable && sampled);
  endfunction

  // Expected posts and words, due a fixed number of cycles after the ACT
  typedef struct {
    longint      due;
    bit          post;
    int unsigned rank;
    int unsigned bank;
    int unsigned row;
    int unsigned flat;
    bit          valid[TB_ENTRIES];
    int unsigned erow[TB_ENTRIES];
    int unsigned count[TB_ENTRIES];
    int unsigned spill;
  } expect_t;

  expect_t expected      [$];
  longint  posts_seen;
  longint  acts_sent;
  longint  samples_seen;
  longint  table_posts;

  // Stimulus knobs
  int      p_act;
  int      p_same_bank;
  int      row_span;
  int      bank_span;
  int      hammer_mode;
  int      hot_bank;
  int      hot_row;
  int      sides;
  int      p_tick;
  int      tick_every;
  bit      check_sampler;
  int      last_bank;
  int      side_index;

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : $urandom % limit;
  endfunction

  task automatic pick_act();
    int unsigned flat;
    int unsigned row;
    act_valid = (rand_below(100) < p_act);
    if (!act_valid) return;
    unique case (hammer_mode)
      // Random banks and rows, with a chance of repeating the bank
      0: begin
        if (rand_below(100) < p_same_bank) flat = last_bank;
        else flat = rand_below(bank_span);
        row = rand_below(row_span);
      end
      // One bank, an aggressor set of 'sides' rows two apart plus decoys
      default: begin
        flat = hot_bank;
        if (rand_below(100) < 80) begin
          row = hot_row + 2 * side_index;
          side_index = (side_index + 1) % sides;
        end else begin
          row = rand_below(row_span) + 1000;
        end
      end
    endcase
    last_bank = flat;
    act_rank  = RANK_W'(flat / BANKS_PER_RANK);
    act_bank  = BANK_W'(flat % BANKS_PER_RANK);
    act_row   = ROW_W'(row);
  endtask

  // Checks of the registered outputs, in the cycle they are due
  task automatic check_due();
    if (expected.size() > 0 && expected[0].due == cycle) begin
      expect_t   e;
      frt_word_t w;
      e = expected.pop_front();
      checks++;
      if (post_valid !== e.post) begin
        fail($sformatf(
             "post %0b, expected %0b for bank %0d row %0d", post_valid, e.post, e.flat, e.row));
      end else if (e.post && (post_rank != e.rank || post_bank != e.bank || post_row != e.row)) begin
        fail($sformatf(
             "post rank %0d bank %0d row %0d, expected %0d %0d %0d",
             post_rank,
             post_bank,
             post_row,
             e.rank,
             e.bank,
             e.row
             ));
      end
      if (!u_frt.wb_valid_q || 32'(u_frt.wb_flat_q) != e.flat) begin
        fail($sformatf("no write-back of bank %0d", e.flat));
      end else begin
        w = u_frt.wb_word_q;
        if (32'(w.spill) != e.spill) begin
          fail($sformatf("bank %0d spill %0d, expected %0d", e.flat, w.spill, e.spill));
        end
        for (int i = 0; i < TB_ENTRIES; i++) begin
          if (w.entry[i].valid != e.valid[i] ||
              (e.valid[i] && (32'(w.entry[i].row) != e.erow[i] ||
                              32'(w.entry[i].count) != e.count[i]))) begin
            fail($sformatf(
                 "bank %0d entry %0d (%0b, row %0d, count %0d), expected (%0b, %0d, %0d)",
                 e.flat,
                 i,
                 w.entry[i].valid,
                 w.entry[i].row,
                 w.entry[i].count,
                 e.valid[i],
                 e.erow[i],
                 e.count[i]
                 ));
          end
        end
      end
      if (post_valid) posts_seen++;
    end else if (post_valid) begin
      fail("post with no ACT due");
    end
  endtask

  // Misra-Gries guarantee on the model: the estimate of a row never falls
  // below its true count, and an untracked row never exceeds the spillover.
  function automatic void check_guarantee(int unsigned bank, int unsigned row);
    int unsigned key;
    int unsigned estimate;
    bit          tracked;
    key = bank * 65536 + row;
    tracked = 1'b0;
    estimate = m_spill[bank];
    for (int i = 0; i < TB_ENTRIES; i++) begin
      if (m_valid[bank][i] && m_row[bank][i] == row) begin
        tracked  = 1'b1;
        estimate = m_count[bank][i];
      end
    end
    if (truth.exists(key) && truth[key] > estimate && estimate < TB_COUNT_MAX) begin
      fail($sformatf(
           "bank %0d row %0d true count %0d above estimate %0d (tracked %0b)",
           bank,
           row,
           truth[key],
           estimate,
           tracked
           ));
    end
    if (truth.exists(key) && truth[key] * (TB_ENTRIES + 1) > window_acts[bank] && !tracked) begin
      fail($sformatf(
           "bank %0d row %0d with %0d of %0d ACTs is not in the table",
           bank,
           row,
           truth[key],
           window_acts[bank]
           ));
    end
  endfunction

  // One cycle: check what is due, drive, check the sampler, advance the models
  task automatic step_cycle(bit drive_acts);
    bit          clear;
    bit          posted;
    int unsigned flat;
    int unsigned key;
    expect_t     e;

    @(negedge clk);
    check_due();

    // Sampler state
    if (u_sampler.lfsr_a_q !== model_a || u_sampler.lfsr_b_q !== model_b) begin
      fail($sformatf(
           "LFSR state %08x %08x, expected %08x %08x",
           u_sampler.lfsr_a_q,
           u_sampler.lfsr_b_q,
           model_a,
           model_b
           ));
    end
    if (seed_a_zero !== model_a_zero || seed_b_zero !== model_b_zero) begin
      fail($sformatf(
           "seed zero flags %0b%0b, expected %0b%0b",
           seed_a_zero,
           seed_b_zero,
           model_a_zero,
           model_b_zero
           ));
    end

    if (drive_acts) pick_act();
    else act_valid = 1'b0;
    window_tick = (tick_every > 0) ? ((cycle % tick_every) == 0) : (rand_below(1000) < p_tick);

    #1;
    if (gold !== (model_a ^ model_b)) fail("Gold output differs from the model");
    if (sample !== (sampler_enable && act_valid && ((model_a ^ model_b) & 32'hffff) < sampler_prob))
    begin
      fail($sformatf("sample %0b, model disagrees (gold %08x, prob %0d)", sample, gold, sampler_prob
           ));
    end
    checks++;

    // Window clear happens before this cycle's ACT
    clear = 1'b0;
    if (window_tick) begin
      m_ticks++;
      if (m_ticks >= ((window == 0) ? 1 : window)) begin
        clear   = 1'b1;
        m_ticks = 0;
      end
    end
    if (clear) model_clear();

    if (act_valid) begin
      acts_sent++;
      flat = act_rank * BANKS_PER_RANK + act_bank;
      key  = flat * 65536 + act_row;
      if (sample) samples_seen++;
      posted = model_act(flat, act_row, sample);
      window_acts[flat]++;
      truth[key] = truth.exists(key) ? truth[key] + 1 : 1;
      if (posted && !(drfm_enable && sample)) table_posts++;
      if (posted) truth[key] = 0;
      check_guarantee(flat, act_row);
      e.due  = cycle + POST_LATENCY;
      e.post = posted;
      e.rank = act_rank;
      e.bank = act_bank;
      e.row  = act_row;
      e.flat = flat;
      for (int i = 0; i < TB_ENTRIES; i++) begin
        e.valid[i] = m_valid[flat][i];
        e.erow[i]  = m_row[flat][i];
        e.count[i] = m_count[flat][i];
      end
      e.spill = m_spill[flat];
      expected.push_back(e);
    end

    // LFSR models step at the edge
    if (seed_a_load) begin
      model_a      = (seed_a == 0) ? REF_SEED_FIXED : seed_a;
      model_a_zero = (seed_a == 0);
    end else begin
      model_a = lfsr_step(model_a, REF_POLY_A);
    end
    if (seed_b_load) begin
      model_b      = (seed_b == 0) ? REF_SEED_FIXED : seed_b;
      model_b_zero = (seed_b == 0);
    end else begin
      model_b = lfsr_step(model_b, REF_POLY_B);
    end

    // Test code that runs after this edge acts on the next cycle. The delay
    // keeps its input changes clear of the edge itself.
    @(posedge clk);
    #1;
  endtask

  // One process steps the cycles, so the stepping code is built only once
  int run_left;
  bit run_drive;

  initial begin
    run_left = 0;
    forever begin
      wait (run_left > 0);
      step_cycle(run_drive);
      run_left--;
    end
  end

  task automatic run(int n, bit drive_acts = 1'b1);
    run_drive = drive_acts;
    run_left  = n;
    wait (run_left == 0);
  endtask

  task automatic drain();
    seed_a_load = 1'b0;
    seed_b_load = 1'b0;
    run(POST_LATENCY + 2, 1'b0);
  endtask

  task automatic reset_all();
    rst_n          = 1'b0;
    seed_a         = 32'h0000_0001;
    seed_b         = 32'h0000_0001;
    seed_a_load    = 1'b0;
    seed_b_load    = 1'b0;
    sampler_enable = 1'b0;
    sampler_prob   = 16'd64;
    act_valid      = 1'b0;
    act_rank       = '0;
    act_bank       = '0;
    act_row        = '0;
    window_tick    = 1'b0;
    drfm_enable    = 1'b1;
    threshold      = 12'd64;
    window         = 16'd4;
    q_push         = 1'b0;
    q_push_bank    = '0;
    q_push_row     = '0;
    q_pop          = 1'b0;
    ref_all        = 1'b0;
    ref_set        = 1'b0;
    ref_set_index  = '0;
    rfm_enable     = 1'b1;
    raaimt         = 8'd64;
    raammt         = 10'd192;
    rfm_done       = 1'b0;
    p_act          = 50;
    p_same_bank    = 30;
    row_span       = 40;
    bank_span      = TB_BANKS;
    hammer_mode    = 0;
    hot_bank       = 5;
    hot_row        = 100;
    sides          = 2;
    side_index     = 0;
    p_tick         = 0;
    tick_every     = 0;
    last_bank      = 0;
    // Reset is released just after an edge, so the first cycle checked
    // holds the reset value and the next edge takes the first step.
    repeat (3) @(posedge clk);
    #1;
    rst_n        = 1'b1;
    model_a      = REF_SEED_FIXED;
    model_b      = REF_SEED_FIXED;
    model_a_zero = 1'b0;
    model_b_zero = 1'b0;
    m_ticks      = 0;
    model_clear();
    expected.delete();
  endtask

  // Sampler tests
  task automatic test_sampler_reset();
    run(200_000, 1'b0);
  endtask

  task automatic test_sampler_seed();
    for (int round = 0; round < 20; round++) begin
      seed_a = $urandom;
      seed_b = $urandom;
      seed_a_load = rand_below(2) == 0;
      seed_b_load = !seed_a_load || rand_below(2) == 0;
      run(1, 1'b0);
      seed_a_load = 1'b0;
      seed_b_load = 1'b0;
      // The first state after the load is the seed itself
      run(1, 1'b0);
      run(rand_below(20_000) + 1, 1'b0);
    end
  endtask

  task automatic test_sampler_zero_seed();
    seed_a = 32'h0;
    seed_a_load = 1'b1;
    run(1, 1'b0);
    seed_a_load = 1'b0;
    run(1000, 1'b0);
    if (!seed_a_zero || seed_b_zero) fail("zero seed on A not flagged alone");
    seed_b = 32'h0;
    seed_b_load = 1'b1;
    run(1, 1'b0);
    seed_b_load = 1'b0;
    run(1000, 1'b0);
    if (!seed_a_zero || !seed_b_zero) fail("zero seeds on A and B not both flagged");
    // Both registers now run from the fixed value, never from zero
    run(50_000, 1'b0);
    seed_a = 32'h1234_5678;
    seed_a_load = 1'b1;
    run(1, 1'b0);
    seed_a_load = 1'b0;
    run(1000, 1'b0);
    if (seed_a_zero || !seed_b_zero) fail("non-zero seed on A did not clear its flag alone");
    // Zero seed and a pulse in the same cycle on both
    seed_a = 32'h0;
    seed_b = 32'h0;
    seed_a_load = 1'b1;
    seed_b_load = 1'b1;
    run(1, 1'b0);
    seed_a_load = 1'b0;
    seed_b_load = 1'b0;
    run(1000, 1'b0);
  endtask

  task automatic test_sampler_rate();
    real rate;
    real target;
    sampler_enable = 1'b1;
    drfm_enable    = 1'b1;
    threshold      = 12'd4095;
    sampler_prob   = 16'd1024;
    p_act          = 100;
    row_span       = 60_000;
    seed_a         = $urandom;
    seed_b         = $urandom;
    seed_a_load    = 1'b1;
    seed_b_load    = 1'b1;
    run(1, 1'b0);
    seed_a_load = 1'b0;
    seed_b_load = 1'b0;
    run(400_000);
    drain();
    rate   = real'(samples_seen) / real'(acts_sent);
    target = 1024.0 / 65536.0;
    $display("RESULT sampler_rate: %0d of %0d ACTs sampled, %f against %f", samples_seen,
             acts_sent, rate, target);
    if (rate < target * 0.9 || rate > target * 1.1) fail("sample rate off by more than 10%");
    // Disabled sampler takes nothing
    sampler_enable = 1'b0;
    samples_seen   = 0;
    run(10_000);
    drain();
    if (samples_seen != 0) fail("disabled sampler sampled");
  endtask

  // Table tests
  task automatic test_frt_random();
    threshold = 12'd24;
    window    = 16'd2;
    for (int round = 0; round < 6; round++) begin
      // Rounds 4 and 5 clear the table often enough to keep the spillover
      // below the threshold; the others let it flood
      p_tick         = (round >= 4) ? 10 : 0;
      p_act          = (round == 0) ? 100 : 30 + 20 * round;
      p_same_bank    = (round == 1) ? 90 : 30;
      bank_span      = (round == 2) ? 2 : TB_BANKS;
      row_span       = (round == 3) ? 400 : 24;
      sampler_enable = (round == 3 || round == 5);
      sampler_prob   = 16'd2000;
      run(50_000);
    end
    drain();
    $display("RESULT frt_random: %0d ACTs, %0d table posts", acts_sent, table_posts);
  endtask

  task automatic test_frt_hammer();
    hammer_mode = 1;
    p_act       = 100;
    row_span    = 64;
    window      = 16'd1;
    tick_every  = 4000;
    for (int round = 0; round < 6; round++) begin
      sides     = (round < 2) ? 2 : 3 + 5 * round;
      threshold = 12'(round < 3 ? 64 : 400);
      hot_bank  = rand_below(TB_BANKS);
      hot_row   = rand_below(60_000);
      run(40_000);
      drain();
    end
    drain();
    $display("RESULT frt_hammer: %0d ACTs, %0d table posts", acts_sent, table_posts);
    if (table_posts == 0) fail("hammer streams posted no DRFM from the table");
  endtask

  task automatic test_frt_epoch();
    threshold = 12'd40;
    row_span  = 30;
    p_tick    = 2;
    for (int round = 0; round < 4; round++) begin
      window = 16'(round);
      run(30_000);
    end
    // A bank left idle across two clears must still read as empty
    window    = 16'd1;
    p_tick    = 0;
    bank_span = 1;
    run(2000);
    run(100, 1'b0);
    window_tick = 1'b1;
    tick_every  = 50;
    run(200, 1'b0);
    tick_every = 0;
    run(2000);
    // Clear in the cycles around back-to-back ACTs of one bank
    p_same_bank = 100;
    p_act       = 100;
    tick_every  = 7;
    run(20_000);
    tick_every = 0;
    drain();
  endtask

  task automatic test_frt_post();
    bank_span = 1;
    row_span  = 1;
    p_act     = 100;
    threshold = 12'd10;
    run(500);
    drain();
    if (posts_seen != 50) fail($sformatf("%0d posts from 500 ACTs at threshold 10", posts_seen));
    // Threshold zero posts every ACT, and a disabled table posts nothing
    threshold = 12'd0;
    run(200);
    drain();
    drfm_enable = 1'b0;
    posts_seen  = 0;
    run(6000);
    drain();
    if (posts_seen != 0) fail("posts with DRFM disabled");
    drfm_enable = 1'b1;
    threshold   = 12'd4095;
    run(200);
    drain();
  endtask

  // DRFM queue: merge, drop and order against a queue model
  task automatic test_drfm_queue();
    int unsigned model_bank[$];
    int unsigned model_row [$];
    longint      drops;
    longint      merges;
    drops  = 0;
    merges = 0;
    for (int i = 0; i < 20_000; i++) begin
      bit hit;
      bit pop_now;
      bit exp_drop;
      @(negedge clk);
      if ((model_bank.size() > 0) != q_head_valid) fail("queue head valid differs");
      else if (q_head_valid && (q_head_bank != model_bank[0] || q_head_row != model_row[0]))
        fail("queue head differs");
      if (q_full != (model_bank.size() == TB_QUEUE_DEPTH)) fail("queue full differs");
      q_push      = rand_below(100) < 60;
      q_push_bank = BANK_W'(rand_below(3));
      q_push_row  = ROW_W'(rand_below(4));
      q_pop       = q_head_valid && rand_below(100) < 30;
      #1;
      hit = 1'b0;
      foreach (model_bank[j]) begin
        if (model_bank[j] == q_push_bank && model_row[j] == q_push_row) hit = 1'b1;
      end
      pop_now  = q_pop && model_bank.size() > 0;
      exp_drop = q_push && !hit && model_bank.size() == TB_QUEUE_DEPTH && !pop_now;
      if (q_drop != exp_drop) fail("queue drop differs");
      checks++;
      if (q_push && hit) merges++;
      if (exp_drop) drops++;
      if (pop_now) begin
        void'(model_bank.pop_front());
        void'(model_row.pop_front());
      end
      if (q_push && !hit && !exp_drop) begin
        model_bank.push_back(q_push_bank);
        model_row.push_back(q_push_row);
      end
    end
    @(negedge clk);
    q_push = 1'b0;
    q_pop  = 1'b0;
    $display("RESULT drfm_queue: %0d merged, %0d dropped", merges, drops);
    if (drops == 0 || merges == 0) fail("queue stream hit no merge or no drop");
  endtask

  // RAA counters and RFM request against a counter model
  task automatic test_raa();
    int unsigned counts         [BANKS_PER_RANK];
    int unsigned rfms;
    int unsigned pending_since;
    int unsigned history        [             3] [BANKS_PER_RANK];
    bit          rfm_valid_prev;
    rfm_valid_prev = 1'b0;
    foreach (counts[b]) counts[b] = 0;
    foreach (history[h, b]) history[h][b] = 0;
    rfms          = 0;
    pending_since = 0;
    raaimt        = 8'd16;
    raammt        = 10'd40;
    for (int i = 0; i < 60_000; i++) begin
      int unsigned max_count;
      int unsigned best_set;
      int unsigned set_max[4];
      @(negedge clk);
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        if (32'(u_raa.raa_q[b]) != counts[b]) begin
          fail($sformatf("RAA bank %0d is %0d, expected %0d", b, u_raa.raa_q[b], counts[b]));
        end
        // act_block follows the count of the previous cycle
        if (act_block[b] != (history[0][b] >= raammt)) fail($sformatf("act_block of bank %0d", b));
      end
      // A new request names the set with the highest count two cycles back
      foreach (set_max[s]) set_max[s] = 0;
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        if (history[1][b] > set_max[b%4]) set_max[b%4] = history[1][b];
      end
      best_set = 0;
      for (int s = 1; s < 4; s++) if (set_max[s] > set_max[best_set]) best_set = s;
      if (rfm_valid && !rfm_valid_prev && 32'(rfm_set) != best_set) begin
        fail($sformatf("RFM request for set %0d, highest count in set %0d", rfm_set, best_set));
      end
      rfm_valid_prev = rfm_valid;
      max_count = 0;
      for (int b = 0; b < BANKS_PER_RANK; b++) if (counts[b] > max_count) max_count = counts[b];
      if (max_count >= raaimt && !rfm_valid) pending_since++;
      else pending_since = 0;
      if (pending_since > 3) fail("bank at RAAIMT with no RFM request");
      if (rfm_urgent && !rfm_valid) fail("urgent without a request");
      // Drive ACTs to rank 0 only, never to a blocked bank
      act_valid = rand_below(100) < 70;
      act_rank  = '0;
      act_bank  = BANK_W'(rand_below(8) == 0 ? 3 : rand_below(BANKS_PER_RANK));
      if (act_block[IDX_W_TB'(act_bank)]) act_valid = 1'b0;
      act_row = '0;
      ref_all = !act_valid && rand_below(2000) == 0;
      ref_set = !act_valid && !ref_all && rand_below(1000) == 0;
      ref_set_index = 2'(rand_below(4));
      // An RFM on the broadcast both ends the request and refreshes its set
      rfm_done = !act_valid && !ref_all && !ref_set && rfm_valid && rand_below(20) == 0;
      if (rfm_done) begin
        ref_set       = 1'b1;
        ref_set_index = rfm_set;
      end
      #1;
      for (int h = 2; h > 0; h--) history[h] = history[h-1];
      history[0] = counts;
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        if (ref_all || (ref_set && b % 4 == ref_set_index)) begin
          counts[b] = (counts[b] > raaimt) ? counts[b] - raaimt : 0;
        end else if (act_valid && act_bank == b && counts[b] < 1023) begin
          counts[b]++;
        end
      end
      if (rfm_done) rfms++;
      checks++;
    end
    @(negedge clk);
    act_valid = 1'b0;
    ref_all   = 1'b0;
    ref_set   = 1'b0;
    rfm_done  = 1'b0;
    $display("RESULT raa: %0d RFMs issued", rfms);
    if (rfms == 0) fail("no RFM was requested");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    posts_seen = 0;
    acts_sent = 0;
    samples_seen = 0;
    table_posts = 0;
    watchdog_limit = 5_000_000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sampler_reset";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();
    unique case (test_name)
      "sampler_reset":     test_sampler_reset();
      "sampler_seed":      test_sampler_seed();
      "sampler_zero_seed": test_sampler_zero_seed();
      "sampler_rate":      test_sampler_rate();
      "frt_random":        test_frt_random();
      "frt_hammer":        test_frt_hammer();
      "frt_epoch":         test_frt_epoch();
      "frt_post":          test_frt_post();
      "drfm_queue":        test_drfm_queue();
      "raa":               test_raa();
      "unit_maint":        test_unit_maint();
      "unit_hammer":       test_unit_hammer();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
    if (expected.size() != 0) fail($sformatf("%0d expected posts never checked", expected.size()));
    if (errors == 0) begin
      if (acts_sent > 0) begin
        $display("PASS %s (seed %0d, %0d checks, %0d ACTs, %0d posts)", test_name, seed, checks,
                 acts_sent, posts_seen);
      end else begin
        $display("PASS %s (seed %0d, %0d checks)", test_name, seed, checks);
      end
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
