// Self-test of the DRAM model with legal and illegal command streams

// The self-test is behavioral. Its monitors count with blocking updates, its state is set at
// declaration, its helper classes live in this file, and key_of() takes 32-bit integers of which
// it uses the low bits.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module oxl_dram_model_tb;
  import oxl_pkg::*;

  typedef logic [PHY_DATA_W-1:0] line_t;
  typedef logic [LINE_ADDR_W-1:0] line_key_t;

  // One scheduled command, t in nCK from the start of the stream
  typedef struct packed {
    longint     t;
    int         slot;
    logic [3:0] code;
    int         rank;
    int         bank;
    int         arg;
    logic       ap;
  } event_t;

  typedef struct packed {
    longint due;
    logic   check;
    line_t  data;
  } expect_t;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  logic                  phy_init_done = 1'b0;
  logic                  phy_cmd0_valid = 1'b0;
  logic [           3:0] phy_cmd0_cmd = '0;
  logic [    RANK_W-1:0] phy_cmd0_rank = '0;
  logic [    BANK_W-1:0] phy_cmd0_bank = '0;
  logic [     ROW_W-1:0] phy_cmd0_row = '0;
  logic [     COL_W-1:0] phy_cmd0_col = '0;
  logic                  phy_cmd0_ap = 1'b0;
  logic [   PHASE_W-1:0] phy_cmd0_phase = '0;
  logic                  phy_cmd1_valid = 1'b0;
  logic [           3:0] phy_cmd1_cmd = '0;
  logic [    RANK_W-1:0] phy_cmd1_rank = '0;
  logic [    BANK_W-1:0] phy_cmd1_bank = '0;
  logic [     ROW_W-1:0] phy_cmd1_row = '0;
  logic [     COL_W-1:0] phy_cmd1_col = '0;
  logic                  phy_cmd1_ap = 1'b0;
  logic [   PHASE_W-1:0] phy_cmd1_phase = '0;
  logic                  phy_wr_valid;
  logic [PHY_DATA_W-1:0] phy_wr_data;
  logic                  phy_rd_valid;
  logic [PHY_DATA_W-1:0] phy_rd_data;

  always #5 clk = ~clk;

  oxl_dram_model dram (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_init_done (phy_init_done),
      .phy_cmd0_valid(phy_cmd0_valid),
      .phy_cmd0_cmd  (phy_cmd0_cmd),
      .phy_cmd0_rank (phy_cmd0_rank),
      .phy_cmd0_bank (phy_cmd0_bank),
      .phy_cmd0_row  (phy_cmd0_row),
      .phy_cmd0_col  (phy_cmd0_col),
      .phy_cmd0_ap   (phy_cmd0_ap),
      .phy_cmd0_phase(phy_cmd0_phase),
      .phy_cmd1_valid(phy_cmd1_valid),
      .phy_cmd1_cmd  (phy_cmd1_cmd),
      .phy_cmd1_rank (phy_cmd1_rank),
      .phy_cmd1_bank (phy_cmd1_bank),
      .phy_cmd1_row  (phy_cmd1_row),
      .phy_cmd1_col  (phy_cmd1_col),
      .phy_cmd1_ap   (phy_cmd1_ap),
      .phy_cmd1_phase(phy_cmd1_phase),
      .phy_wr_valid  (phy_wr_valid),
      .phy_wr_data   (phy_wr_data),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data)
  );

  // Cycle count, numbered like the model's
  longint tb_cycle = 0;
  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Write data, WRDATA_DELAY cycles after each WR
  line_t slot1_data = '0;
  bit    feed_enable = 1'b1;
  int    feed_delay = WRDATA_DELAY;
  logic  wr_force = 1'b0;
  logic  wr_pipe                   [8];
  line_t wr_data_pipe              [8];

  always @(posedge clk) begin
    for (int i = 7; i > 0; i--) begin
      wr_pipe[i] <= wr_pipe[i-1];
      wr_data_pipe[i] <= wr_data_pipe[i-1];
    end
    wr_pipe[0] <= feed_enable && phy_cmd1_valid && (phy_cmd1_cmd == CMD_WR);
    wr_data_pipe[0] <= slot1_data;
  end

  initial begin
    for (int i = 0; i < 8; i++) begin
      wr_pipe[i] = 1'b0;
      wr_data_pipe[i] = '0;
    end
  end

  assign phy_wr_valid = wr_pipe[3'(feed_delay-1)] | wr_force;
  assign phy_wr_data  = wr_data_pipe[3'(feed_delay-1)];

  // Read returns against the expected queue
  expect_t expected[$];
  bit check_data = 1'b1;
  line_t last_return;
  int unsigned return_errors = 0;
  int unsigned stray_returns = 0;
  int unsigned missing_returns = 0;
  longint stray_cycle = 0;
  longint rd_due = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == tb_cycle) begin
        if (!phy_rd_valid) missing_returns++;
        else if (expected[0].check && phy_rd_data !== expected[0].data) begin
          return_errors++;
          $display("tb: return data mismatch in cycle %0d", tb_cycle);
        end
        void'(expected.pop_front());
      end else if (phy_rd_valid) begin
        stray_returns++;
        stray_cycle = tb_cycle;
      end
      if (expected.size() != 0) rd_due = expected[0].due;
    end
  end

  // These helpers are called from hundreds of places, so they live in classes. That keeps the
  // simulator from inlining them at every call and bloating the build.
  class stream_c;
    event_t events[$];

    function void push(longint t, int slot, logic [3:0] code, int rank, int bank, int arg, bit ap);
      event_t e;
      e.t = t;
      e.slot = slot;
      e.code = code;
      e.rank = rank;
      e.bank = bank;
      e.arg = arg;
      e.ap = ap;
      events.push_back(e);
    endfunction

    function int count();
      return events.size();
    endfunction

    function event_t get(int i);
      return events[i];
    endfunction

    function void sort();
      events.sort() with (item.t);
    endfunction

    function void clear();
      events.delete();
    endfunction
  endclass

  class results_c;
    int unsigned failures = 0;
    int unsigned checks = 0;
    string scenario = "";

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failures++;
        $display("FAIL %s: %s", scenario, what);
      end
    endfunction

    function void flags(int unsigned got, int unsigned n, string rule, int unsigned got_rule,
                        bit returns_ok);
      checks++;
      if (got != n) begin
        failures++;
        $display("FAIL %s: %0d violations, expected %0d", scenario, got, n);
      end else if (rule != "" && got_rule != n) begin
        failures++;
        $display("FAIL %s: expected %0d of rule %s", scenario, n, rule);
      end else if (!returns_ok) begin
        failures++;
        $display("FAIL %s: read return mismatch", scenario);
      end else begin
        $display("ok   %s", scenario);
      end
    endfunction

    function int unsigned failed();
      return failures;
    endfunction

    function int unsigned checked();
      return checks;
    endfunction
  endclass

  stream_c stream = new();
  results_c results = new();
  line_t shadow[line_key_t];
  int tb_open_row[RANKS][BANKS_PER_RANK];
  bit tb_open[RANKS][BANKS_PER_RANK];
  int unsigned base_violations;
  int unsigned base_rule[string];
  int unsigned base_returns[3];

  function automatic int default_slot(logic [3:0] code);
    return (code == CMD_RD || code == CMD_WR) ? 1 : 0;
  endfunction

  function automatic void add(longint t, cmd_e cmd, int rank = 0, int bank = 0, int arg = 0,
                              bit ap = 1'b0);
    stream.push(t, default_slot(cmd), cmd, rank, bank, arg, ap);
  endfunction

  function automatic void add_raw(longint t, int slot, logic [3:0] code, int rank = 0, int bank = 0,
                                  int arg = 0);
    stream.push(t, slot, code, rank, bank, arg, 1'b0);
  endfunction

  function automatic line_key_t key_of(int rank, int bank, int row, int col);
    return {rank[RANK_W-1:0], bank[BANK_W-1:0], row[ROW_W-1:0], col[COL_W-1:0]};
  endfunction

  function automatic line_t pattern(line_key_t key, int salt);
    line_t data;
    for (int i = 0; i < PHY_DATA_W / 32; i++) data[i*32+:32] = {key[15:0], 16'(i + salt * 97)};
    return data;
  endfunction

  function automatic void clear_pins();
    phy_cmd0_valid = 1'b0;
    phy_cmd1_valid = 1'b0;
  endfunction

  function automatic void drive(event_t e, longint cycle);
    if (e.slot == 0) begin
      phy_cmd0_valid = 1'b1;
      phy_cmd0_cmd   = e.code;
      phy_cmd0_rank  = e.rank[RANK_W-1:0];
      phy_cmd0_bank  = e.bank[BANK_W-1:0];
      phy_cmd0_row   = e.arg[ROW_W-1:0];
      phy_cmd0_col   = e.arg[COL_W-1:0];
      phy_cmd0_ap    = e.ap;
      phy_cmd0_phase = 2'(e.t % NCK_PER_CYCLE);
    end else begin
      phy_cmd1_valid = 1'b1;
      phy_cmd1_cmd   = e.code;
      phy_cmd1_rank  = e.rank[RANK_W-1:0];
      phy_cmd1_bank  = e.bank[BANK_W-1:0];
      phy_cmd1_row   = e.arg[ROW_W-1:0];
      phy_cmd1_col   = e.arg[COL_W-1:0];
      phy_cmd1_ap    = e.ap;
      phy_cmd1_phase = 2'(e.t % NCK_PER_CYCLE);
    end

    // Shadow of the expected memory contents and returns
    if (e.code == CMD_ACT) begin
      tb_open[e.rank][e.bank] = 1'b1;
      tb_open_row[e.rank][e.bank] = e.arg;
    end else if (e.code == CMD_PRE) begin
      tb_open[e.rank][e.bank] = 1'b0;
    end else if (e.code == CMD_RD || e.code == CMD_WR) begin
      line_key_t key;
      key = key_of(e.rank, e.bank, tb_open_row[e.rank][e.bank], e.arg);
      if (e.code == CMD_WR) begin
        slot1_data = pattern(key, int'(cycle));
        if (feed_enable && feed_delay == WRDATA_DELAY) shadow[key] = slot1_data;
      end else begin
        expect_t x;
        x.due   = cycle + longint'(dram.rd_latency());
        x.check = tb_open[e.rank][e.bank] && check_data;
        x.data  = shadow.exists(key) ? shadow[key] : '0;
        expected.push_back(x);
      end
      if (e.ap) tb_open[e.rank][e.bank] = 1'b0;
    end
  endfunction

  // The stream player and the scenario reset each run in one process of their own, and the
  // tasks only hand them their arguments. Calling them as plain tasks from every scenario would
  // copy their bodies into each call site.
  event play_go;
  event play_done;
  int play_tail = 0;
  event start_go;
  event start_done;
  string start_name;
  timing_t start_timing;
  bit start_init;
  bit start_exact;

  task automatic play(int tail = 0);
    play_tail = tail;
    ->play_go;
    @(play_done);
  endtask

  // Most streams here are hand-made for the DRAM timing rules and pay no heed to the
  // controller's refresh count, so the exact refresh checks run only where a scenario asks.
  task automatic start(string name, timing_t t = TIMING_DEFAULT, bit init = 1'b1,
                       bit exact = 1'b0);
    start_name   = name;
    start_timing = t;
    start_init   = init;
    start_exact  = exact;
    ->start_go;
    @(start_done);
  endtask

  // Plays the stream from the current cycle and waits for every return.
  initial begin
    forever begin
      longint base;
      longint last;
      longint length;
      int next;
      @(play_go);
      base = tb_cycle;
      last = 0;
      stream.sort();
      for (int i = 0; i < stream.count(); i++) if (stream.get(i).t > last) last = stream.get(i).t;
      length = last / longint'(NCK_PER_CYCLE) + longint'(dram.rd_latency()) + 8 + longint'(play_tail);
      next = 0;
      for (longint c = 0; c <= length; c++) begin
        bit used[2];
        used[0] = 1'b0;
        used[1] = 1'b0;
        while (next < stream.count() && stream.get(
            next
        ).t / longint'(NCK_PER_CYCLE) == c) begin
          event_t e;
          e = stream.get(next);
          if (used[e.slot]) $fatal(1, "tb: two commands in one slot of cycle %0d", c);
          used[e.slot] = 1'b1;
          drive(e, base + c);
          next++;
        end
        @(posedge clk);
        #1;
        clear_pins();
      end
      stream.clear();
      ->play_done;
    end
  end

  // Every scenario starts from a power-on of the channel and a fresh rise of phy_init_done.
  // Memory contents persist in the model, so the shadow is kept too.
  initial begin
    forever begin
      @(start_go);
      results.scenario = start_name;
      clear_pins();
      rst_n = 1'b1;
      phy_init_done = 1'b0;
      repeat (2) @(posedge clk);
      #1;
      dram.power_on();
      dram.set_exact_checks(start_exact);
      dram.set_timing(start_timing);
      dram.set_rd_latency(16);
      dram.set_refresh(1'b1, 1'b0, 4);
      @(posedge clk);
      #1;
      phy_init_done = start_init;
      @(posedge clk);
      #1;
      expected.delete();
      for (int r = 0; r < RANKS; r++) begin
        for (int b = 0; b < BANKS_PER_RANK; b++) begin
          tb_open[r][b] = 1'b0;
          tb_open_row[r][b] = 0;
        end
      end
      feed_enable = 1'b1;
      feed_delay = WRDATA_DELAY;
      check_data = 1'b1;
      base_violations = dram.violations;
      base_rule = dram.channel.violation_count;
      base_returns[0] = return_errors;
      base_returns[1] = stray_returns;
      base_returns[2] = missing_returns;
      ->start_done;
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic int unsigned rule_delta(string rule);
    int unsigned now;
    int unsigned was;
    now = dram.rule_count(rule);
    was = base_rule.exists(rule) ? base_rule[rule] : 0;
    return now - was;
  endfunction

  // Exactly n violations in the scenario, all of them of rule when one is named.
  function automatic void expect_flags(int unsigned n, string rule = "");
    results.flags(dram.violations - base_violations, n, rule, rule_delta(rule),
                  return_errors == base_returns[0] && missing_returns == base_returns[2]);
  endfunction

  function automatic void expect_true(bit condition, string what);
    results.check(condition, what);
  endfunction

  // Short timing set for the hammer and data scenarios
  function automatic timing_t fast_timing();
    timing_t t;
    t = TIMING_DEFAULT;
    t.cl = 8'd8;
    t.cwl = 8'd6;
    t.rcd = 8'd4;
    t.rp = 8'd4;
    t.ras = 8'd8;
    t.rc = 8'd12;
    t.rrd_s = 8'd2;
    t.rrd_l = 8'd2;
    t.ccd_s = 8'd4;
    t.ccd_l = 8'd4;
    t.faw = 8'd8;
    t.wtr_s = 8'd2;
    t.wtr_l = 8'd2;
    t.rtp = 8'd2;
    t.wr = 8'd4;
    t.rtw = 8'd4;
    t.rfc = 12'd16;
    t.rfcsb = 12'd16;
    t.rfm = 12'd16;
    t.drfm = 12'd16;
    return t;
  endfunction

  // Legal streams

  task automatic legal_mixed();
    start("legal mixed stream");
    add(0, CMD_ACT, 0, 0, 5);
    add(4, CMD_ACT, 1, 0, 9);
    add(8, CMD_ACT, 0, 4, 7);
    add(39, CMD_RD, 0, 0, 1);
    add(47, CMD_RD, 0, 4, 2);
    add(55, CMD_RD, 1, 0, 3);
    add(63, CMD_WR, 0, 0, 3);
    add(100, CMD_PRE, 0, 4);
    add(104, CMD_PRE, 1, 0);
    add(129, CMD_RD, 0, 0, 3);
    add(143, CMD_REFAB, 1);
    add(177, CMD_PRE, 0, 0);
    add(216, CMD_ACT, 0, 0, 6);
    add(255, CMD_WR, 0, 0, 9, 1'b1);
    add(851, CMD_ACT, 1, 0, 9);
    play();
    expect_flags(0);
    expect_true(dram.cnt_commands >= 15, "commands not counted");
  endtask

  task automatic legal_slots();
    start("legal slots and phases");
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(40, CMD_RD, 0, 0, 0);
    add(42, CMD_ACT, 0, 8, 1);
    add(51, CMD_RD, 0, 4, 0);
    add(53, CMD_ACT, 1, 0, 1);
    add(61, CMD_ACT, 1, 4, 1);
    add(95, CMD_RD, 1, 0, 0);
    play();
    expect_flags(0);
  endtask

  task automatic legal_auto_precharge();
    start("legal auto-precharge, RD");
    add(0, CMD_ACT, 0, 0, 1);
    add(100, CMD_RD, 0, 0, 0, 1'b1);
    add(157, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(0);

    start("legal auto-precharge, RD at tRAS", tras_rc_timing());
    add(0, CMD_ACT, 0, 0, 1);
    add(40, CMD_RD, 0, 0, 0, 1'b1);
    add(116, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(0);

    start("legal auto-precharge, WR");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 0, 1'b1);
    add(192, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(0);

    start("legal auto-precharge, RD after WR");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 0);
    add(135, CMD_RD, 0, 0, 0, 1'b1);
    add(192, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(0);
  endtask

  function automatic timing_t tras_rc_timing();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rc = 8'd100;
    return t;
  endfunction

  task automatic legal_faw_and_refresh();
    start("legal tFAW edge");
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(16, CMD_ACT, 0, 8, 1);
    add(24, CMD_ACT, 0, 12, 1);
    add(32, CMD_ACT, 0, 16, 1);
    play();
    expect_flags(0);

    start("legal refresh commands");
    add(0, CMD_REFSB, 0, 0);
    add(20, CMD_ACT, 0, 1, 3);
    add(97, CMD_PRE, 0, 1);
    add(40, CMD_RFM, 1, 2);
    add(60, CMD_ACT, 1, 0, 3);
    add(80, CMD_DRFM, 1, 3, 9);
    add(90, CMD_ACT, 1, 7, 3);
    add(312, CMD_REFSB, 0, 1 + 4 * 3);
    add(312 + 312, CMD_REFSB, 0, 2);
    add(312 + 624, CMD_REFSB, 0, 3);
    play();
    expect_flags(0);
  endtask

  // Illegal streams, one broken rule each

  task automatic bank_state_errors();
    int unsigned closed_before;
    start("ACT to an open bank");
    add(0, CMD_ACT, 0, 0, 1);
    add(116, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "ACT to open bank");

    start("RD to a closed bank");
    add(0, CMD_RD, 0, 0, 1);
    play();
    expect_flags(1, "RD to closed bank");

    start("WR to a closed bank");
    add(0, CMD_WR, 0, 0, 1);
    play();
    expect_flags(1, "WR to closed bank");

    start("RD after auto-precharge");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_RD, 0, 0, 1, 1'b1);
    add(51, CMD_RD, 0, 0, 2);
    play();
    expect_flags(1, "RD to closed bank");

    start("PRE to a closed bank does nothing");
    closed_before = dram.cnt_pre_closed;
    add(0, CMD_PRE, 0, 3);
    add(39, CMD_ACT, 0, 3, 1);
    add(116, CMD_PRE, 0, 3);
    add(155, CMD_PRE, 0, 3);
    add(194, CMD_ACT, 0, 3, 2);
    play();
    expect_flags(0);
    expect_true(dram.cnt_pre_closed == closed_before + 2, "PRE to a closed bank counted");

    start("tRP from a PRE to a closed bank");
    add(0, CMD_PRE, 0, 3);
    add(38, CMD_ACT, 0, 3, 1);
    play();
    expect_flags(1, "tRP");

    start("PRE to a closed bank keeps a later auto-precharge");
    add(0, CMD_ACT, 0, 3, 1);
    add(100, CMD_RD, 0, 3, 0, 1'b1);
    add(110, CMD_PRE, 0, 3);
    add(118 + 38, CMD_ACT, 0, 3, 2);
    play();
    expect_flags(1, "tRP");

    start("REFab with an open bank");
    add(0, CMD_ACT, 1, 31, 1);
    add(100, CMD_REFAB, 1);
    play();
    expect_flags(1, "REFab with open bank");

    start("REFsb with an open bank of its set");
    add(0, CMD_ACT, 0, 5, 1);
    add(100, CMD_REFSB, 0, 0);
    add(412, CMD_REFSB, 0, 1);
    play();
    expect_flags(1, "REFsb with open bank");

    start("RFM with an open bank of its set");
    add(0, CMD_ACT, 0, 5, 1);
    add(100, CMD_RFM, 0, 1);
    play();
    expect_flags(1, "RFM with open bank");

    start("DRFM to an open bank");
    add(0, CMD_ACT, 0, 5, 1);
    add(100, CMD_DRFM, 0, 5, 1);
    play();
    expect_flags(1, "DRFM with open bank");
  endtask

  task automatic bank_timing_errors();
    timing_t t;

    start("tRCD");
    add(0, CMD_ACT, 0, 0, 1);
    add(38, CMD_RD, 0, 0, 1);
    play();
    expect_flags(1, "tRCD");

    start("tRAS");
    add(0, CMD_ACT, 0, 0, 1);
    add(76, CMD_PRE, 0, 0);
    play();
    expect_flags(1, "tRAS");

    t = TIMING_DEFAULT;
    t.rc = 8'd130;
    start("tRC", t);
    add(0, CMD_ACT, 0, 0, 1);
    add(77, CMD_PRE, 0, 0);
    add(116, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "tRC");

    start("tRP");
    add(0, CMD_ACT, 0, 0, 1);
    add(100, CMD_PRE, 0, 0);
    add(138, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "tRP");

    start("tRTP");
    add(0, CMD_ACT, 0, 0, 1);
    add(70, CMD_RD, 0, 0, 1);
    add(87, CMD_PRE, 0, 0);
    play();
    expect_flags(1, "tRTP");

    start("tWR");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 1);
    add(152, CMD_PRE, 0, 0);
    play();
    expect_flags(1, "tWR");

    start("auto-precharge of RD, then ACT one nCK early");
    add(0, CMD_ACT, 0, 0, 1);
    add(100, CMD_RD, 0, 0, 0, 1'b1);
    add(156, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "tRP");

    start("auto-precharge held to tRAS, then ACT one nCK early", tras_rc_timing());
    add(0, CMD_ACT, 0, 0, 1);
    add(40, CMD_RD, 0, 0, 0, 1'b1);
    add(115, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "tRP");

    start("auto-precharge of WR, then ACT one nCK early");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 0, 1'b1);
    add(191, CMD_ACT, 0, 0, 2);
    play();
    expect_flags(1, "tRP");

    start("auto-precharge of RD inside write recovery");
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 0);
    add(105, CMD_RD, 0, 0, 0, 1'b1);
    play();
    expect_flags(1, "tWR (auto-precharge)");
  endtask

  task automatic rank_timing_errors();
    timing_t t;

    start("tRRD_L");
    add(0, CMD_ACT, 0, 0, 1);
    add(11, CMD_ACT, 0, 1, 1);
    play();
    expect_flags(1, "tRRD_L");

    start("tRRD_S");
    add(0, CMD_ACT, 0, 0, 1);
    add(7, CMD_ACT, 0, 4, 1);
    play();
    expect_flags(1, "tRRD_S");

    start("tRRD_S not applied across ranks");
    add(0, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    play();
    expect_flags(0);

    t = TIMING_DEFAULT;
    t.faw = 8'd40;
    start("tFAW", t);
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(16, CMD_ACT, 0, 8, 1);
    add(24, CMD_ACT, 0, 12, 1);
    add(32, CMD_ACT, 0, 16, 1);
    play();
    expect_flags(1, "tFAW");

    start("tCCD_L, RD");
    add(0, CMD_ACT, 0, 0, 1);
    add(12, CMD_ACT, 0, 1, 1);
    add(51, CMD_RD, 0, 0, 1);
    add(62, CMD_RD, 0, 1, 1);
    play();
    expect_flags(1, "tCCD_L");

    start("tCCD_S, RD");
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(47, CMD_RD, 0, 0, 1);
    add(54, CMD_RD, 0, 4, 1);
    play();
    expect_flags(1, "tCCD_S");

    start("tCCD_L, WR");
    add(0, CMD_ACT, 0, 0, 1);
    add(12, CMD_ACT, 0, 1, 1);
    add(51, CMD_WR, 0, 0, 1);
    add(62, CMD_WR, 0, 1, 1);
    play();
    expect_flags(1, "tCCD_L");

    start("tCCD_S, WR");
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(47, CMD_WR, 0, 0, 1);
    add(54, CMD_WR, 0, 4, 1);
    play();
    expect_flags(1, "tCCD_S");

    start("tWTR_L");
    add(0, CMD_ACT, 0, 0, 1);
    add(12, CMD_ACT, 0, 1, 1);
    add(51, CMD_WR, 0, 0, 1);
    add(116, CMD_RD, 0, 1, 1);
    play();
    expect_flags(1, "tWTR_L");

    start("tWTR_S");
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(47, CMD_WR, 0, 0, 1);
    add(94, CMD_RD, 0, 4, 1);
    play();
    expect_flags(1, "tWTR_S");

    start("tWTR not applied across ranks");
    add(0, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    add(47, CMD_WR, 0, 0, 1);
    add(51, CMD_RD, 1, 0, 1);
    play();
    expect_flags(0);

    t = TIMING_DEFAULT;
    t.rtw = 8'd16;
    start("tRTW across ranks", t);
    add(0, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    add(39, CMD_RD, 0, 0, 1);
    add(50, CMD_WR, 1, 0, 1);
    play();
    expect_flags(1, "tRTW");

    start("tRANK");
    add(0, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    add(39, CMD_RD, 0, 0, 1);
    add(44, CMD_RD, 1, 0, 1);
    play();
    expect_flags(1, "tRANK");

    start("tRANK edge");
    add(0, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    add(39, CMD_RD, 0, 0, 1);
    add(45, CMD_RD, 1, 0, 1);
    play();
    expect_flags(0);

    t = TIMING_DEFAULT;
    t.ccd_s = 8'd2;
    start("data bus overlap in one rank", t);
    add(0, CMD_ACT, 0, 0, 1);
    add(8, CMD_ACT, 0, 4, 1);
    add(47, CMD_RD, 0, 0, 1);
    add(49, CMD_RD, 0, 4, 1);
    play();
    expect_flags(1, "data bus overlap");
  endtask

  task automatic refresh_timing_errors();
    start("tRFC");
    add(0, CMD_REFAB, 0);
    add(10, CMD_ACT, 1, 0, 1);
    add(707, CMD_ACT, 0, 0, 1);
    play();
    expect_flags(1, "tRFC");

    start("tRFC to the next REFab");
    add(0, CMD_REFAB, 0);
    add(707, CMD_REFAB, 0);
    play();
    expect_flags(1, "tRFC");

    start("tRFCsb to a bank of the set");
    add(0, CMD_REFSB, 0, 0);
    add(20, CMD_ACT, 0, 1, 1);
    add(311, CMD_ACT, 0, 4, 1);
    play();
    expect_flags(1, "tRFCsb");

    start("tRFCsb to the next REFsb");
    add(0, CMD_REFSB, 0, 0);
    add(311, CMD_REFSB, 0, 1);
    play();
    expect_flags(1, "tRFCsb");

    start("tRFCsb to REFab");
    add(0, CMD_REFSB, 0, 0);
    add(311, CMD_REFAB, 0);
    play();
    expect_flags(1, "tRFCsb");

    start("tRFM");
    add(0, CMD_RFM, 0, 2);
    add(10, CMD_ACT, 0, 0, 1);
    add(311, CMD_ACT, 0, 6, 1);
    play();
    expect_flags(1, "tRFM");

    start("tDRFM");
    add(0, CMD_DRFM, 0, 3, 9);
    add(10, CMD_ACT, 0, 7, 1);
    add(575, CMD_ACT, 0, 3, 1);
    play();
    expect_flags(1, "tDRFM");

    start("tDRFM to RFM of its set");
    add(0, CMD_DRFM, 0, 3, 9);
    add(575, CMD_RFM, 0, 3);
    play();
    expect_flags(1, "tDRFM");

    start("tRP before REFab");
    add(0, CMD_ACT, 0, 0, 1);
    add(77, CMD_PRE, 0, 0);
    add(115, CMD_REFAB, 0);
    play();
    expect_flags(1, "tRP");

    start("REFsb out of set order");
    add(0, CMD_REFSB, 0, 1);
    play();
    expect_flags(1, "REFsb order");
  endtask

  task automatic slot_errors();
    start("command bus, same cycle");
    add(0, CMD_ACT, 0, 0, 1);
    add(40, CMD_ACT, 0, 4, 1);
    add(41, CMD_RD, 0, 0, 1);
    play();
    expect_flags(1, "command bus");

    start("command bus, phase 3 into the next cycle");
    add(3, CMD_ACT, 0, 0, 1);
    add(4, CMD_ACT, 1, 0, 1);
    play();
    expect_flags(1, "command bus");

    start("RD in slot 0");
    add(0, CMD_ACT, 0, 0, 1);
    add_raw(40, 0, CMD_RD, 0, 0, 1);
    play();
    expect_flags(1, "column command in slot 0");

    start("ACT in slot 1");
    add_raw(0, 1, CMD_ACT, 0, 0, 1);
    play();
    expect_flags(1, "row command in slot 1");

    start("NOP with valid");
    add_raw(0, 0, CMD_NOP);
    play();
    expect_flags(1, "NOP with valid");

    start("unknown command code");
    add_raw(0, 1, 4'd11);
    play();
    expect_flags(1, "unknown command code");

    start("command before phy_init_done", TIMING_DEFAULT, 1'b0);
    add(0, CMD_ACT, 0, 0, 1);
    play();
    expect_flags(1, "command before phy_init_done");
    phy_init_done = 1'b1;

    start("valid during reset");
    rst_n = 1'b0;
    idle(1);
    phy_cmd0_valid = 1'b1;
    phy_cmd0_cmd = CMD_ACT;
    idle(1);
    clear_pins();
    rst_n = 1'b1;
    idle(2);
    expect_flags(1, "valid during reset");

    start("last command at the first reset edge");
    rst_n = 1'b0;
    phy_cmd0_valid = 1'b1;
    phy_cmd0_cmd = CMD_ACT;
    phy_cmd0_bank = 5'd9;
    idle(1);
    clear_pins();
    idle(2);
    rst_n = 1'b1;
    idle(2);
    expect_flags(0);
    expect_true(dram.channel.bank_open[0][9], "command at the first reset edge taken");
  endtask

  task automatic write_data_errors();
    start("write data missing");
    feed_enable = 1'b0;
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 1);
    play();
    expect_flags(1, "write data missing");

    start("write data stray");
    wr_force = 1'b1;
    idle(1);
    wr_force = 1'b0;
    idle(2);
    expect_flags(1, "write data stray");

    start("write data one cycle late");
    feed_delay = WRDATA_DELAY + 1;
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 1);
    play();
    expect_flags(2);
    expect_true(rule_delta("write data missing") == 1 && rule_delta("write data stray") == 1,
                "late write data is one missing and one stray");

    start("write data one cycle early");
    feed_delay = WRDATA_DELAY - 1;
    add(0, CMD_ACT, 0, 0, 1);
    add(39, CMD_WR, 0, 0, 1);
    play();
    expect_flags(2);
  endtask

  task automatic refresh_bound();
    timing_t t;
    timing_t longer;
    t = TIMING_DEFAULT;
    t.refi = 16'd400;

    start("refresh bound, all-bank, breached in both ranks", t);
    dram.set_refresh(1'b1, 1'b0, 1);
    idle(350);
    expect_flags(2, "refresh bound");

    start("refresh bound, all-bank, met", t);
    dram.set_refresh(1'b1, 1'b0, 1);
    add(200, CMD_REFAB, 0);
    add(204, CMD_REFAB, 1);
    add(200 + 708, CMD_REFAB, 0);
    add(204 + 708, CMD_REFAB, 1);
    play();
    idle(200);
    expect_flags(0);

    start("refresh bound, same-bank, one set missing", t);
    dram.set_refresh(1'b1, 1'b1, 1);
    add(80, CMD_REFSB, 0, 0);
    add(392, CMD_REFSB, 0, 1);
    add(704, CMD_REFSB, 0, 2);
    add(84, CMD_REFAB, 1);
    add(792, CMD_REFAB, 1);
    play();
    idle(100);
    expect_flags(1, "refresh bound");

    start("refresh bound, same-bank, met", t);
    dram.set_refresh(1'b1, 1'b1, 1);
    add(80, CMD_REFSB, 0, 0);
    add(392, CMD_REFSB, 0, 1);
    add(704, CMD_REFSB, 0, 2);
    add(1016, CMD_REFSB, 0, 3);
    add(84, CMD_REFAB, 1);
    add(792, CMD_REFAB, 1);
    play();
    idle(60);
    expect_flags(0);

    // A longer tREFI takes over from the last tick, so the tick that the old interval would put
    // at cycle 300 moves to 700.
    start("refresh bound, tREFI change", t);
    dram.set_refresh(1'b1, 1'b0, 1);
    base_violations = dram.violations;
    idle(250);
    longer = t;
    longer.refi = 16'd2000;
    dram.begin_timing_change(longer);
    dram.end_timing_change();
    idle(400);
    expect_flags(0);
    idle(100);
    expect_flags(2, "refresh bound");

    start("refresh bound, disabled", t);
    dram.set_refresh(1'b0, 1'b0, 1);
    idle(400);
    expect_flags(0);
  endtask

  task automatic timing_change();
    timing_t slow;
    timing_t quick;
    slow = TIMING_DEFAULT;
    slow.rcd = 8'd50;
    quick = TIMING_DEFAULT;
    quick.rcd = 8'd30;

    // Inside the window the smaller of the two values applies, and after it the new one.
    start("timing change, old value applies in the window");
    dram.begin_timing_change(slow);
    add(0, CMD_ACT, 0, 0, 1);
    add(45, CMD_RD, 0, 0, 1);
    add(100, CMD_ACT, 0, 4, 1);
    add(138, CMD_RD, 0, 4, 1);
    play();
    expect_flags(1, "tRCD");
    dram.end_timing_change();
    base_violations = dram.violations;
    base_rule = dram.channel.violation_count;
    add(0, CMD_ACT, 0, 8, 1);
    add(45, CMD_RD, 0, 8, 1);
    play();
    expect_flags(1, "tRCD");

    start("timing change, new value applies in the window");
    dram.begin_timing_change(quick);
    add(0, CMD_ACT, 0, 0, 1);
    add(35, CMD_RD, 0, 0, 1);
    add(100, CMD_ACT, 0, 4, 1);
    add(129, CMD_RD, 0, 4, 1);
    play();
    expect_flags(1, "tRCD");
    dram.end_timing_change();
    base_violations = dram.violations;
    base_rule = dram.channel.violation_count;
    add(0, CMD_ACT, 0, 8, 1);
    add(30, CMD_RD, 0, 8, 1);
    play();
    expect_flags(0);
  endtask

  task automatic data_path();
    line_t raw;
    line_t got;
    line_t mask;

    start("write then read back", fast_timing());
    add(0, CMD_ACT, 0, 9, 77);
    add(4, CMD_WR, 0, 9, 5);
    add(12, CMD_WR, 0, 9, 6);
    add(24, CMD_RD, 0, 9, 5);
    add(28, CMD_RD, 0, 9, 6);
    add(32, CMD_RD, 0, 9, 7);
    play();
    expect_flags(0);
    expect_true(dram.peek(0, 9, 77, 5) == shadow[key_of(0, 9, 77, 5)], "peek of written line");
    expect_true(dram.peek(0, 9, 77, 7) == '0, "unwritten line reads zero");

    start("poke, peek and exact read latency", fast_timing());
    dram.set_rd_latency(20);
    for (int i = 0; i < PHY_DATA_W / 32; i++) raw[i*32+:32] = 32'hA5000000 + i;
    dram.poke(1, 17, 300, 2, raw);
    expect_true(dram.peek(1, 17, 300, 2) == raw, "poke then peek");
    shadow[key_of(1, 17, 300, 2)] = raw;
    add(0, CMD_ACT, 1, 17, 300);
    add(8, CMD_RD, 1, 17, 2);
    play();
    expect_flags(0);
    expect_true(stray_returns == base_returns[1], "no stray returns");

    start("device layout", fast_timing());
    raw = '0;
    for (int b = 0; b < BEATS; b++) raw[b*BEAT_W+3*SYM_W+:SYM_W] = 8'(8'h30 + b);
    dram.poke(0, 0, 0, 0, raw);
    shadow[key_of(0, 0, 0, 0)] = raw;
    expect_true(dram.peek_device(0, 0, 0, 0, 3) == 64'h3736353433323130, "device 3 word");
    expect_true(dram.peek_device(0, 0, 0, 0, 2) == 64'h0, "device 2 word");
    expect_flags(0);

    start("dead device", fast_timing());
    for (int i = 0; i < PHY_DATA_W / 32; i++) raw[i*32+:32] = 32'h1234_0000 + i;
    dram.poke(0, 2, 40, 1, raw);
    shadow[key_of(0, 2, 40, 1)] = raw;
    dram.set_dead_device(0, 4, 1'b1);
    check_data = 1'b0;
    add(0, CMD_ACT, 0, 2, 40);
    add(4, CMD_RD, 0, 2, 1);
    play();
    dram.set_dead_device(0, 4, 1'b0);
    expect_true(dram.peek(0, 2, 40, 1) == raw, "dead device leaves the stored line alone");
    expect_flags(0);
    expect_true(last_return_differs(raw) == 4, "only device 4 differs on a dead-device read");

    start("corrupt symbols once", fast_timing());
    mask = '0;
    mask[0*BEAT_W+2*SYM_W+:SYM_W] = 8'h5A;
    mask[7*BEAT_W+9*SYM_W+:SYM_W] = 8'h01;
    dram.poke(0, 2, 41, 1, raw);
    dram.corrupt_symbols(0, 2, 41, 1, mask);
    got = dram.peek(0, 2, 41, 1);
    expect_true(got == (raw ^ mask), "corruption applied");
    shadow[key_of(0, 2, 41, 1)] = raw ^ mask;
    add(0, CMD_ACT, 0, 2, 41);
    add(4, CMD_RD, 0, 2, 1);
    add(8, CMD_RD, 0, 2, 1);
    play();
    expect_flags(0);

    start("stray valid injection", fast_timing());
    dram.inject_stray_valid();
    idle(3);
    expect_true(stray_returns == base_returns[1] + 1, "one stray valid");
    expect_flags(0);

    // The stray is requested in the cycle before a return falls due, so it must come one later.
    start("stray valid waits for a free cycle", fast_timing());
    check_data = 1'b0;
    add(0, CMD_ACT, 0, 2, 41);
    add(4, CMD_RD, 0, 2, 1);
    fork
      play();
      begin
        repeat (dram.rd_latency()) @(posedge clk);
        #2;
        dram.inject_stray_valid();
      end
    join
    expect_true(stray_returns == base_returns[1] + 1, "stray valid after the due return");
    expect_true(stray_cycle == rd_due + 1, "stray valid one cycle after the due return");
    expect_flags(0);

    start("dropped return", fast_timing());
    check_data = 1'b0;
    add(0, CMD_ACT, 0, 2, 41);
    add(4, CMD_RD, 0, 2, 1);
    add(8, CMD_RD, 0, 2, 2);
    dram.drop_next_return();
    play();
    expect_true(missing_returns == base_returns[2] + 1, "one return dropped");
    base_returns[2] = missing_returns;
    expect_flags(0);
  endtask

  // The one device whose bytes in the last return differ from raw, or 99
  always @(posedge clk) if (phy_rd_valid) last_return <= phy_rd_data;

  function automatic int last_return_differs(line_t raw);
    int found;
    int count;
    found = 99;
    count = 0;
    for (int d = 0; d < DEVICES; d++) begin
      bit differs;
      differs = 1'b0;
      for (int b = 0; b < BEATS; b++) begin
        if (last_return[b*BEAT_W+d*SYM_W+:SYM_W] != raw[b*BEAT_W+d*SYM_W+:SYM_W]) differs = 1'b1;
      end
      if (differs) begin
        found = d;
        count++;
      end
    end
    return (count == 1) ? found : 99;
  endfunction

  // ACT and PRE pairs at the fast timing set, one every 12 nCK
  longint hammer_t;

  function automatic void hammer(int rank, int bank, int row, int times);
    for (int i = 0; i < times; i++) begin
      add(hammer_t, CMD_ACT, rank, bank, row);
      add(hammer_t + 8, CMD_PRE, rank, bank);
      hammer_t += 12;
    end
  endfunction

  function automatic void maint(cmd_e cmd, int rank, int bank, int row = 0);
    add(hammer_t, cmd, rank, bank, row);
    hammer_t += 20;
  endfunction

  function automatic int unsigned victim_of(int rank, int bank, int row);
    return dram.victim_count(rank, bank, row);
  endfunction

  task automatic reset_pulse(int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
    idle(1);
  endtask

  task automatic idle_until(longint at);
    while (tb_cycle < at) idle(1);
  endtask

  task automatic hammer_oracle();
    int unsigned over;
    int p;
    int q;
    int k;

    // Banks 24 to 29 of rank 0 are not used by the scenarios above.
    start("hammer oracle", fast_timing());
    dram.set_victim_limit(3);
    over = dram.victims_over_limit;
    hammer_t = 0;
    hammer(0, 24, 1000, 5);
    play();
    expect_true(victim_of(0, 24, 999) == 5 && victim_of(0, 24, 1001) == 5, "double-sided counts");
    expect_true(victim_of(0, 24, 1000) == 0, "aggressor is no victim of itself");
    expect_true(dram.max_victim_count == 5, "max victim count");
    expect_true(dram.channel.max_victim_bank == 24 && dram.channel.max_victim_row == 999,
                "place of the max victim count");
    expect_true(dram.victims_over_limit == over + 2, "two victims over the limit");
    over = dram.victims_over_limit;

    hammer_t = 0;
    maint(CMD_DRFM, 0, 24, 1000);
    play();
    expect_true(victim_of(0, 24, 999) == 0 && victim_of(0, 24, 1001) == 0,
                "DRFM refreshes both sides");

    // All-bank mode: the next refresh of bank 24 covers rows p to p+7, the one after p+8 to p+15.
    p = 8 * int'(dram.bank_refreshes(0, 24) % 8192);
    hammer_t = 0;
    hammer(0, 24, p + 6, 2);
    hammer(0, 24, p + 8, 1);
    maint(CMD_REFAB, 0, 0);
    play();
    expect_true(victim_of(0, 24, p + 5) == 0 && victim_of(0, 24, p + 7) == 0, "REFab rows");
    expect_true(victim_of(0, 24, p + 9) == 1, "row past the REFab rows");
    hammer_t = 0;
    hammer(0, 24, p + 6, 1);
    maint(CMD_REFAB, 0, 0);
    play();
    expect_true(victim_of(0, 24, p + 9) == 0, "next REFab rows");
    expect_true(victim_of(0, 24, p + 5) == 1 && victim_of(0, 24, p + 7) == 1,
                "rows before the next REFab rows");

    hammer_t = 0;
    hammer(0, 24, 3000, 3);
    maint(CMD_RFM, 0, 0);
    play();
    expect_true(victim_of(0, 24, 2999) == 3 && victim_of(0, 24, 3001) == 3,
                "RFM refreshes no row");

    // REFsb of set 0 moves the count of banks 0, 4, ..., 28 only, and REFab moves every bank. A
    // REFsb is a same-bank refresh, so it covers 4 rows at k mod 16,384.
    q = 4 * int'(dram.bank_refreshes(0, 28) % 16384);
    k = int'(dram.bank_refreshes(0, 25));
    hammer_t = 0;
    hammer(0, 28, q + 1, 1);
    hammer(0, 25, 8 * (k % 8192) + 3, 1);
    hammer(0, 24, 0, 1);
    maint(CMD_REFSB, 0, 0);
    play();
    expect_true(victim_of(0, 28, q) == 0 && victim_of(0, 28, q + 2) == 0,
                "REFsb refreshes its set");
    expect_true(victim_of(0, 25, 8 * (k % 8192) + 2) == 1, "REFsb leaves other sets");
    expect_true(int'(dram.bank_refreshes(0, 25)) == k, "REFsb leaves the count of other sets");
    expect_true(victim_of(0, 24, 1) >= 1, "row 1 counted from row 0");
    expect_true(dram.victim_count(0, 24, 32'hFFFF_FFFF) == 0, "no row below 0");

    // Same-bank mode: 16,384 refreshes in the row period and 4 rows per refresh
    dram.set_refresh(1'b1, 1'b1, 4);
    q = 4 * int'(dram.bank_refreshes(0, 29) % 16384);
    hammer_t = 0;
    hammer(0, 29, q + 1, 1);
    hammer(0, 29, q + 4, 1);
    maint(CMD_REFSB, 0, 1);
    play();
    expect_true(victim_of(0, 29, q) == 0 && victim_of(0, 29, q + 2) == 0
                && victim_of(0, 29, q + 3) == 0, "same-bank REFsb rows");
    expect_true(victim_of(0, 29, q + 5) == 1, "row past the same-bank REFsb rows");
    dram.set_refresh(1'b1, 1'b0, 4);
    expect_true(dram.victims_over_limit == over, "no new victims over the limit");

    // A mode change keeps the refresh count of the bank, and the next refresh takes R and n of
    // its own mode: a REFab at k mod 8,192 and then a REFsb at k + 1 mod 16,384. Bank 26 is in
    // set 2, the next set in REFsb order.
    k = int'(dram.bank_refreshes(0, 26));
    hammer_t = 0;
    maint(CMD_REFAB, 0, 0);
    hammer(0, 26, 4 * ((k + 1) % 16384) + 1, 1);
    hammer(0, 26, 8 * ((k + 1) % 8192) + 1, 1);
    maint(CMD_REFSB, 0, 2);
    play();
    expect_true(int'(dram.bank_refreshes(0, 26)) == k + 2, "refresh count runs on across the mode");
    expect_true(victim_of(0, 26, 4 * ((k + 1) % 16384)) == 0
                && victim_of(0, 26, 4 * ((k + 1) % 16384) + 2) == 0,
                "REFsb after REFab covers k mod 16,384");
    expect_true(victim_of(0, 26, 8 * ((k + 1) % 8192) + 2) == 1,
                "REFsb after REFab does not cover k mod 8,192");

    // T holds across a reset, and the counts run on across it.
    hammer_t = 0;
    hammer(0, 26, 5000, 3);
    play();
    reset_pulse(4);
    hammer_t = 0;
    hammer(0, 26, 5000, 3);
    play();
    expect_true(dram.victims_over_limit == over + 2, "T kept across a reset");
    hammer_t = 0;
    hammer(0, 26, 5000, 1);
    hammer(0, 26, 6000, 4);
    play();
    expect_true(victim_of(0, 26, 4999) == 7, "victim count kept across a reset");
    expect_true(dram.victims_over_limit == over + 4, "past T before and after the reset");
    expect_flags(0);
  endtask

  // The model keeps bank state, timing history and data in flight across a controller reset.
  task automatic reset_carry();
    timing_t t;
    longint base;
    int extra;

    start("open bank across a reset");
    add(0, CMD_ACT, 0, 2, 1);
    play();
    reset_pulse(5);
    add(0, CMD_ACT, 0, 2, 1);
    play();
    expect_flags(1, "ACT to open bank");

    start("tRFC across a reset");
    add(0, CMD_REFAB, 0);
    play();
    reset_pulse(5);
    add(0, CMD_ACT, 0, 0, 1);
    play();
    expect_flags(1, "tRFC");

    start("write data during a reset");
    add(0, CMD_ACT, 0, 1, 7);
    add(39, CMD_WR, 0, 1, 3);
    fork
      play();
      begin
        idle(10);
        rst_n = 1'b0;
        idle(8);
        rst_n = 1'b1;
      end
    join
    add(0, CMD_RD, 0, 1, 3);
    play();
    expect_flags(0);

    start("read return after a reset");
    add(0, CMD_ACT, 0, 1, 7);
    add(39, CMD_RD, 0, 1, 3);
    fork
      play();
      begin
        idle(11);
        rst_n = 1'b0;
        idle(8);
        rst_n = 1'b1;
      end
    join
    expect_flags(0);

    // Ticks every 100 cycles from the start, so tick k falls in cycle 100 k. The ticks from the
    // start of a reset to the end of its recovery wait (about 1,024 cycles) are added to the
    // bound, and only the reset and its grace window go unchecked. With POSTPONE 4 and no
    // refresh, the first flag comes at tick 6 plus what the reset added.
    t = TIMING_DEFAULT;
    t.refi = 16'd400;
    t.rfc = 12'd16;
    start("refresh bound, the ticks of a reset and its recovery are added", t);
    base = tb_cycle;
    idle_until(base + 300);
    reset_pulse(20);
    idle_until(base + 1550);
    extra = int'(dram.refresh_extra(0));
    expect_true(extra == int'(dram.refresh_extra(1)) && extra == int'(dram.channel.window_ticks)
                && (extra == 10 || extra == 11), "ticks of the reset and its recovery added");
    idle_until(base + 100 * longint'(6 + extra) - 50);
    expect_flags(0);
    idle_until(base + 100 * longint'(6 + extra) + 50);
    expect_flags(2, "refresh bound");

    // With POSTPONE 15 and no refresh the ranks owe 20 when the reset begins. The controller
    // restarts at 16, so the 4 beyond it stay with the bound next to the ticks of the reset.
    start("refresh bound, owed beyond 16 at a reset", t);
    dram.set_refresh(1'b1, 1'b0, 15);
    base = tb_cycle;
    idle_until(base + 2050);
    expect_flags(8, "refresh bound");
    reset_pulse(20);
    idle_until(base + 3250);
    extra = int'(dram.refresh_extra(0));
    expect_true(extra == int'(dram.refresh_extra(1)) && extra == int'(dram.channel.window_ticks) + 4,
                "owed beyond 16 added");
    idle_until(base + 3350);
    expect_flags(10, "refresh bound");
  endtask

  // The controller's refresh count, ACT blocks and RAAMMT block. The count follows the
  // controller's own tREFI, which is the reset value here, so a refresh falls due every 2,340
  // cycles from the rise of phy_init_done. Register writes are handed to the model as the
  // top-level bench does, with the last cycle of the access phase.
  localparam longint EXACT_INTERVAL = TIMING_DEFAULT.refi / NCK_PER_CYCLE;

  function automatic timing_t exact_timing();
    return fast_timing();
  endfunction

  // First due cycle from now, in cycles from the start of the next play(). An earlier scenario
  // can leave the model at tREFI 9,361, so the due nCK is rounded up to its cycle.
  function automatic longint first_due();
    return (dram.channel.exact_next_nck + longint'(NCK_PER_CYCLE) - 1) / longint'(NCK_PER_CYCLE) -
        tb_cycle;
  endfunction

  task automatic exact_refresh_checks();
    longint due;
    longint base;

    start("exact checks, ACT two cycles after the due cycle and refreshes paid", exact_timing(),
          1'b1, 1'b1);
    due = first_due();
    add(4 * (due + 2), CMD_ACT, 0, 0, 1);
    add(4 * (due + 3), CMD_REFAB, 1);
    add(4 * (due + 4), CMD_PRE, 0, 0);
    add(4 * (due + 5), CMD_REFAB, 0);
    add(4 * (due + 9), CMD_ACT, 0, 0, 2);
    play();
    expect_flags(0);

    start("exact checks, ACT three cycles after the due cycle", exact_timing(), 1'b1, 1'b1);
    due = first_due();
    add(4 * (due + 3), CMD_ACT, 0, 0, 1);
    add(4 * (due + 5), CMD_PRE, 0, 0);
    add(4 * (due + 6), CMD_REFAB, 0);
    play();
    expect_flags(1, "ACT with refresh pending");

    // At tREFI 9,361 nCK after a swap the second refresh falls due at nCK 18,721 from the rise,
    // which is a quarter cycle into cycle 4,680, so the due cycle is 4,681
    for (int late = 0; late <= 1; late++) begin
      timing_t longer;
      longint  second;
      longer = exact_timing();
      longer.refi = 16'd9361;
      start(late ? "exact checks, ACT three cycles after a due cycle that rounds up" :
            "exact checks, ACT two cycles after a due cycle that rounds up", exact_timing(), 1'b1,
            1'b1);
      dram.begin_timing_change(longer);
      dram.end_timing_change(tb_cycle - 1);
      due = first_due();
      second = due + 2341;
      add(4 * (due + 4), CMD_REFAB, 0);
      add(4 * (due + 5), CMD_REFAB, 1);
      add(4 * (second + 2 + late), CMD_ACT, 0, 0, 1);
      add(4 * (second + 4 + late), CMD_PRE, 0, 0);
      add(4 * (second + 6 + late), CMD_REFAB, 0);
      add(4 * (second + 7 + late), CMD_REFAB, 1);
      play();
      if (late) expect_flags(1, "ACT with refresh pending");
      else expect_flags(0);
    end

    start("exact checks, REFab before the first due cycle", exact_timing(), 1'b1, 1'b1);
    due = first_due();
    add(4 * (due - 10), CMD_REFAB, 0);
    play();
    expect_flags(1, "refresh with none owed");

    // The coarse bound is off here, so only the owed count can flag at the sixth tick
    start("exact checks, owed count past POSTPONE + 1", exact_timing(), 1'b1, 1'b1);
    dram.set_refresh(1'b0, 1'b0, 4);
    base = tb_cycle + first_due();
    idle_until(base + 5 * EXACT_INTERVAL - 5);
    expect_flags(0);
    idle_until(base + 5 * EXACT_INTERVAL + 5);
    expect_flags(2, "refresh bound, owed count");

    // The clear's access phase ends in the due cycle, so each rank owes one refresh in the drain
    start("exact checks, refresh drain after REF_ENABLE is cleared", exact_timing(), 1'b1, 1'b1);
    base = tb_cycle;
    due = first_due();
    dram.register_written(base + due, 12'h004, 32'h0000_01BC, 4'hF);
    add(4 * (due + 10), CMD_REFAB, 0);
    add(4 * (due + 20), CMD_REFAB, 1);
    play();
    expect_flags(0);

    // The timer holds from the clear and runs on from the set
    begin
      longint held_next;
      longint set_end;
      held_next = dram.channel.exact_next_nck;
      set_end = tb_cycle;
      dram.register_written(set_end, 12'h004, 32'h0000_01BD, 4'hF);
      idle(2);
      expect_true(dram.channel.exact_next_nck ==
                  held_next + (set_end - (base + due)) * longint'(NCK_PER_CYCLE),
                  $sformatf("next due nCK %0d after the set, expected %0d held by %0d cycles",
                            dram.channel.exact_next_nck,
                            held_next + (set_end - (base + due)) * longint'(NCK_PER_CYCLE),
                            set_end - (base + due)));
    end

    start("exact checks, refresh with none owed while REF_ENABLE is clear", exact_timing(), 1'b1,
          1'b1);
    base = tb_cycle;
    dram.register_written(base + 10, 12'h004, 32'h0000_01BC, 4'hF);
    add(4 * 20, CMD_REFAB, 0);
    play();
    expect_flags(1, "refresh with none owed");
    dram.register_written(tb_cycle, 12'h004, 32'h0000_01BD, 4'hF);
    idle(2);

    // Rank 0 in same-bank mode owes one refresh and has taken the REFsb of set 0, so only set 1
    // is closed until the clear, whose drain closes set 2 from the last cycle of its access phase
    for (int late = 0; late <= 1; late++) begin
      longint clear_end;
      start(late ? "exact checks, ACT three cycles after the refresh drain starts" :
            "exact checks, ACT two cycles after the refresh drain starts", exact_timing(), 1'b1,
            1'b1);
      base = tb_cycle;
      dram.register_written(base + 2, 12'h004, 32'h0000_01BF, 4'hF);
      due = first_due();
      clear_end = due + 10;
      add(4 * (due + 4), CMD_REFSB, 0, 0);
      dram.register_written(base + clear_end, 12'h004, 32'h0000_01BE, 4'hF);
      add(4 * (clear_end + 2 + late), CMD_ACT, 0, 2, 1);
      add(4 * (clear_end + 5 + late), CMD_PRE, 0, 2);
      add(4 * (clear_end + 8), CMD_REFSB, 0, 1);
      add(4 * (clear_end + 12), CMD_REFSB, 0, 2);
      add(4 * (clear_end + 16), CMD_REFSB, 0, 3);
      play();
      if (late) expect_flags(1, "ACT with refresh pending");
      else expect_flags(0);
      dram.register_written(tb_cycle, 12'h004, 32'h0000_01BD, 4'hF);
      idle(2);
    end

    // RAAIMT 1 and RAAMMT 2, so the second ACT of a bank blocks it until a refresh or RFM
    start("exact checks, third ACT of a bank at RAAMMT", exact_timing(), 1'b1, 1'b1);
    base = tb_cycle;
    dram.register_written(base + 2, 12'h034, 32'h0002_0001, 4'hF);
    add(40, CMD_ACT, 0, 0, 1);
    add(48, CMD_PRE, 0, 0);
    add(52, CMD_ACT, 0, 0, 2);
    add(60, CMD_PRE, 0, 0);
    add(64, CMD_ACT, 0, 0, 3);
    add(72, CMD_PRE, 0, 0);
    play();
    expect_flags(1, "ACT at RAAMMT");

    start("exact checks, RFM below RAAMMT before the third ACT", exact_timing(), 1'b1, 1'b1);
    base = tb_cycle;
    dram.register_written(base + 2, 12'h034, 32'h0002_0001, 4'hF);
    add(40, CMD_ACT, 0, 0, 1);
    add(48, CMD_PRE, 0, 0);
    add(52, CMD_ACT, 0, 0, 2);
    add(60, CMD_PRE, 0, 0);
    add(64, CMD_RFM, 0, 0);
    add(80, CMD_ACT, 0, 0, 3);
    add(88, CMD_PRE, 0, 0);
    play();
    expect_flags(0);
    dram.register_written(tb_cycle, 12'h034, 32'h00C0_0040, 4'hF);
    idle(2);
  endtask

  // One ACT every 8 nCK round all 32 banks of rank 0 (tRRD_S and tFAW exactly), each followed
  // by a RD with auto-precharge 42 nCK later, so the model runs at its busiest legal rate.
  task automatic long_stream();
    start("long legal stream, 40000 cycles");
    dram.set_refresh(1'b0, 1'b0, 4);
    for (int i = 0; i < 20000; i++) begin
      int bank;
      bank = (i % BANK_GROUPS) * BANKS_PER_GROUP + (i / BANK_GROUPS) % BANKS_PER_GROUP;
      add(8 * i, CMD_ACT, 0, bank, 5000 + i / BANKS_PER_RANK);
      add(8 * i + 42, CMD_RD, 0, bank, i % 128, 1'b1);
    end
    play();
    expect_flags(0);
  endtask

  initial begin
    idle(1);
    legal_mixed();
    legal_slots();
    legal_auto_precharge();
    legal_faw_and_refresh();
    bank_state_errors();
    bank_timing_errors();
    rank_timing_errors();
    refresh_timing_errors();
    slot_errors();
    write_data_errors();
    refresh_bound();
    timing_change();
    data_path();
    hammer_oracle();
    reset_carry();
    exact_refresh_checks();
    long_stream();
    dram.final_report();
    if (results.failed() == 0) $display("PASS oxl_dram_model_tb (%0d checks)", results.checked());
    else begin
      $display("FAIL oxl_dram_model_tb: %0d of %0d checks failed", results.failed(),
               results.checked());
      $fatal(1, "self-test failed");
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
