// ECC unit testbench
module oxl_ecc_tb;
  import oxl_pkg::*;

  localparam int unsigned FAST_LATENCY = 2;
  localparam int unsigned SLOW_LATENCY = 8;
  localparam int unsigned SLOW_SPAN = SLOW_LATENCY - FAST_LATENCY;
  localparam int unsigned VEC_WORDS = 4;
  localparam int unsigned VEC_MAX = 1024;
  localparam int unsigned KIND_ENCODE = 1;
  localparam int unsigned KIND_DECODE = 2;
  localparam int unsigned CAT_MARK_PLUS_ONE = 3;
  localparam int unsigned TARGET4_LINES = 1_000_000;
  localparam int unsigned TARGET4_LIMIT = 10;
  // x^20 + x^3 + 1, octal 4000011 in Table A-1 of the pseudorandom code generation thesis
  localparam int unsigned LFSR_DEGREE = 20;
  localparam logic [LFSR_DEGREE-1:0] LFSR_TAPS = 20'h00009;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [PHY_DATA_W-1:0] word_t;
  typedef logic [7:0] sym_t;

  // Clock, reset, DUT
  logic   clk;
  logic   rst_n;
  longint cycle;
  word_t  phy_wr_data;
  word_t  phy_rd_data;
  logic   phy_wr_valid;

  oxl_ecc_if ecc_if ();
  oxl_cfg_if cfg_if ();

  oxl_ecc u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ecc         (ecc_if.ecc),
      .phy_wr_valid(phy_wr_valid),
      .phy_wr_data (phy_wr_data),
      .phy_rd_data (phy_rd_data),
      .cfg         (cfg_if.ecc)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Test state
  string       test_name;
  int          errors;
  longint      watchdog_limit;
  int unsigned seed;

  task automatic fail(string why);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s (cycle %0d)", test_name, why, cycle);
  endtask

  // Stimulus: field arithmetic, reference encoder, line data and faults
  class ecc_stim;
    longint unsigned                   prng_state;
    logic            [LFSR_DEGREE-1:0] lfsr;
    sym_t                              gf_exp     [510];
    int                                gf_log     [256];
    sym_t                              rs_gen     [  5];

    function new(int unsigned seed);
      prng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
      lfsr = LFSR_DEGREE'(1);
      build_field();
    endfunction

    function int unsigned rand32();
      prng_state ^= prng_state << 13;
      prng_state ^= prng_state >> 7;
      prng_state ^= prng_state << 17;
      return prng_state[31:0];
    endfunction

    function int unsigned rand_below(int unsigned limit);
      return rand32() % limit;
    endfunction

    function logic rand_bit();
      return 1'(rand32());
    endfunction


    // Field arithmetic, built from the field polynomial x^8 + x^4 + x^3 + x^2 + 1

    function sym_t tb_mul(sym_t a, sym_t b);
      if (a == 0 || b == 0) return 8'h00;
      return gf_exp[gf_log[a]+gf_log[b]];
    endfunction

    function void build_field();
      int value;
      value = 1;
      for (int i = 0; i < 510; i++) begin
        gf_exp[i] = sym_t'(value);
        if (i < 255) gf_log[value] = i;
        value = value << 1;
        if (value & 'h100) value ^= 'h11d;
      end
      // g(x) = (x + 1)(x + a)(x + a^2)(x + a^3), rs_gen[j] is the x^j coefficient
      rs_gen = '{8'h01, 8'h00, 8'h00, 8'h00, 8'h00};
      for (int r = 0; r < 4; r++) begin
        for (int j = r + 1; j > 0; j--) begin
          rs_gen[j] = rs_gen[j-1] ^ tb_mul(rs_gen[j], gf_exp[r]);
        end
        rs_gen[0] = tb_mul(rs_gen[0], gf_exp[r]);
      end
    endfunction

    // Codeword c, power p to beat and device, as in the specification
    function int sym_offset(int c, int p);
      int o;
      if (p >= 4) begin
        o = 19 - p;
        return 80 * (2 * c + o / 8) + 8 * (o % 8);
      end
      o = 3 - p;
      return 80 * (2 * c + o / 2) + 8 * (8 + o % 2);
    endfunction

    function int dev_power(int dev, int half);
      if (dev < 8) return 19 - (8 * half + dev);
      return 3 - (2 * half + dev - 8);
    endfunction

    function sym_t get_sym(word_t word, int c, int p);
      return word[sym_offset(c, p)+:8];
    endfunction

    function word_t tb_encode(line_t line);
      word_t word;
      word = '0;
      for (int c = 0; c < 4; c++) begin
        sym_t rem[4];
        rem = '{default: 8'h00};
        for (int p = 19; p >= 4; p--) begin
          sym_t data_sym;
          sym_t feedback;
          data_sym = line[8*(16*c+19-p)+:8];
          word[sym_offset(c, p)+:8] = data_sym;
          feedback = data_sym ^ rem[3];
          for (int j = 3; j > 0; j--) rem[j] = rem[j-1] ^ tb_mul(feedback, rs_gen[j]);
          rem[0] = tb_mul(feedback, rs_gen[0]);
        end
        for (int j = 0; j < 4; j++) word[sym_offset(c, j)+:8] = rem[j];
      end
      return word;
    endfunction

    function line_t word_line(word_t word);
      line_t line;
      for (int c = 0; c < 4; c++) begin
        for (int p = 4; p < 20; p++) line[8*(16*c+19-p)+:8] = get_sym(word, c, p);
      end
      return line;
    endfunction

    // Line data from the degree-20 m-sequence

    function logic lfsr_step();
      logic out;
      out  = lfsr[0];
      lfsr = {^(lfsr & LFSR_TAPS), lfsr[LFSR_DEGREE-1:1]};
      return out;
    endfunction

    function line_t next_line();
      line_t line;
      for (int i = 0; i < LINE_W; i++) line[i] = lfsr_step();
      return line;
    endfunction

    // Faults
    function word_t flip_symbol(word_t word, int c, int p);
      word[sym_offset(c, p)+:8] ^= sym_t'(1 + rand_below(255));
      return word;
    endfunction

    function word_t kill_device(word_t word, int dev);
      for (int c = 0; c < 4; c++) begin
        for (int half = 0; half < 2; half++) begin
          word[sym_offset(c, dev_power(dev, half))+:8] = sym_t'(rand32());
        end
      end
      return word;
    endfunction

    function sym_t tb_inv(sym_t a);
      return gf_exp[255-gf_log[a]];
    endfunction

    // Two errors outside the marked device whose erasure-free syndromes point
    // at one of its own positions. The codeword is then beyond correction.
    function word_t alias_pair(word_t word, int c, int mark);
      sym_t y1;
      sym_t y2;
      sym_t target;
      sym_t loc[2];
      sym_t gamma[2];
      sym_t value[2];
      int pos[2];
      y1     = gf_exp[dev_power(mark, 0)];
      y2     = gf_exp[dev_power(mark, 1)];
      target = rand_bit() ? y1 : y2;
      for (int k = 0; k < 2; k++) begin
        do begin
          pos[k] = rand_below(20);
        end while (pos[k] == dev_power(
            mark, 0
        ) || pos[k] == dev_power(
            mark, 1
        ) || (k == 1 && pos[1] == pos[0]));
        loc[k]   = gf_exp[pos[k]];
        gamma[k] = tb_mul(loc[k] ^ y1, loc[k] ^ y2);
      end
      value[0] = sym_t'(1 + rand_below(255));
      value[1] = tb_mul(
          tb_mul(
              value[0], tb_mul(gamma[0], loc[0] ^ target)
          ),
          tb_inv(
              tb_mul(gamma[1], loc[1] ^ target))
      );
      for (int k = 0; k < 2; k++) word[sym_offset(c, pos[k])+:8] ^= value[k];
      return word;
    endfunction

    // Devices whose symbols differ between two words
    function logic [DEVICES-1:0] changed_devices(word_t a, word_t b);
      logic [DEVICES-1:0] mask;
      mask = '0;
      for (int beat = 0; beat < 8; beat++) begin
        for (int dev = 0; dev < DEVICES; dev++) begin
          if (a[80*beat+8*dev+:8] != b[80*beat+8*dev+:8]) mask[dev] = 1'b1;
        end
      end
      return mask;
    endfunction

    // Line check of the specification on a pattern every lane can correct
    function line_status_e rule_status(word_t good, word_t bad, logic marked, int mark);
      logic [DEVICES-1:0] mask;
      logic [DEVICES-1:0] others;
      logic multi;
      mask  = changed_devices(good, bad);
      multi = 1'b0;
      for (int c = 0; c < 4; c++) begin
        int count;
        count = 0;
        for (int p = 0; p < 20; p++) count += int'(get_sym(good, c, p) != get_sym(bad, c, p));
        multi |= (count > 1);
      end
      if (mask == '0) return LS_CLEAN;
      if (marked) begin
        others = mask;
        others[mark] = 1'b0;
        return $countones(others) <= 1 ? LS_CORRECTED : LS_POISONED;
      end
      return ($countones(mask) <= 1 || !multi) ? LS_CORRECTED : LS_POISONED;
    endfunction
  endclass


  ecc_stim stim;

  // Expected lines and the in-order monitor
  typedef struct {
    logic [TAG_W-1:0]   tag;
    logic               rank;
    logic               lost;
    logic               marked;
    logic [DEV_W-1:0]   mark_dev;
    line_status_e       status;
    logic [DEVICES-1:0] mask;
    line_t              data;
    bit                 exact;
    bit                 status_only;
    bit                 target;
    longint             due;
    string              what;
  } expect_t;

  expect_t expected         [$];
  longint  last_slow;
  int      lines_checked;
  int      words_checked;
  int      target_lines;
  int      target_silent;
  int      target_poisoned;
  int      target_corrected;
  int      target_clean;

  always @(negedge clk) begin
    if (rst_n && ecc_if.dec_valid) begin
      if (expected.size() == 0) begin
        fail("dec_valid with no line outstanding");
      end else begin
        expect_t e;
        e = expected.pop_front();
        lines_checked++;
        if (ecc_if.dec.tag != e.tag || ecc_if.dec.rank != e.rank) begin
          fail($sformatf(
               "out of order: tag %0d rank %0d, expected tag %0d rank %0d",
               ecc_if.dec.tag,
               ecc_if.dec.rank,
               e.tag,
               e.rank
               ));
        end
        if (e.due >= 0 && cycle != e.due) begin
          fail($sformatf("tag %0d left at cycle %0d, expected %0d", e.tag, cycle, e.due));
        end
        if (ecc_if.dec.lost != e.lost) fail($sformatf("tag %0d lost flag wrong", e.tag));
        if (ecc_if.dec.marked != e.marked || (e.marked && ecc_if.dec.mark_dev != e.mark_dev))
          fail($sformatf(
               "tag %0d decoded with mark %0b device %0d, entered with mark %0b device %0d",
               e.tag,
               ecc_if.dec.marked,
               ecc_if.dec.mark_dev,
               e.marked,
               e.mark_dev
               ));
        if (e.target) begin
          target_lines++;
          unique case (ecc_if.dec.status)
            LS_POISONED:  target_poisoned++;
            LS_CORRECTED: target_corrected++;
            default:      target_clean++;
          endcase
          if (ecc_if.dec.status != LS_POISONED && ecc_if.dec.data != e.data) target_silent++;
        end else if (e.exact || e.status_only) begin
          if (ecc_if.dec.status != e.status) begin
            fail($sformatf(
                 "tag %0d%s status %s, expected %s",
                 e.tag,
                 e.what,
                 ecc_if.dec.status.name(),
                 e.status.name()
                 ));
          end
          if (e.exact && ecc_if.dec.dev_mask != e.mask) begin
            fail($sformatf(
                 "tag %0d%s dev_mask %b, expected %b", e.tag, e.what, ecc_if.dec.dev_mask, e.mask));
          end
          if (e.exact && ecc_if.dec.data != e.data) begin
            fail($sformatf("tag %0d%s data wrong", e.tag, e.what));
          end
        end
      end
    end
  end

  // Encoder monitor
  word_t enc_expected[$];
  longint enc_due[$];

  always @(negedge clk) begin
    if (rst_n && phy_wr_valid) begin
      if (enc_expected.size() == 0) begin
        fail("phy_wr_valid with no line encoded");
      end else begin
        word_t  want;
        longint due;
        want = enc_expected.pop_front();
        due  = enc_due.pop_front();
        words_checked++;
        if (phy_wr_data != want) fail("encoded word differs from the reference");
        if (cycle != due) fail($sformatf("encoded word at cycle %0d, expected %0d", cycle, due));
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $display("FAIL %s: cycle watchdog at %0d cycles, %0d lines outstanding", test_name, cycle,
               expected.size());
      $fatal(1);
    end
  end

  // Drivers, all changes at the falling edge
  logic [RANKS-1:0]            mark_valid;
  logic [RANKS-1:0][DEV_W-1:0] mark_dev;
  logic [TAG_W-1:0]            next_tag;

  task automatic drive_idle();
    @(negedge clk);
    ecc_if.ret_valid  = 1'b0;
    ecc_if.enc_valid  = 1'b0;
    phy_rd_data       = word_t'({20{stim.rand32()}});
    ecc_if.mark_valid = mark_valid;
    ecc_if.mark_dev   = mark_dev;
  endtask

  // Sends one read return. dirty says whether the word is off the code.
  task automatic send(word_t word, logic rank, logic lost, bit dirty, expect_t e);
    bit slow;
    @(negedge clk);
    ecc_if.ret_valid  = 1'b1;
    ecc_if.ret.tag    = next_tag;
    ecc_if.ret.rank   = rank;
    ecc_if.ret.lost   = lost;
    ecc_if.enc_valid  = 1'b0;
    ecc_if.mark_valid = mark_valid;
    ecc_if.mark_dev   = mark_dev;
    phy_rd_data       = lost ? word_t'({20{stim.rand32()}}) : word;
    slow              = (dirty && !lost) || (last_slow >= 0 && cycle - last_slow <= SLOW_SPAN);
    if (slow) last_slow = cycle;
    e.tag = next_tag;
    e.rank = rank;
    e.lost = lost;
    e.marked = mark_valid[rank] && (int'(mark_dev[rank]) < DEVICES);
    e.mark_dev = mark_dev[rank];
    e.due = cycle + longint'(slow ? SLOW_LATENCY : FAST_LATENCY);
    expected.push_back(e);
    next_tag++;
  endtask

  task automatic drain();
    int waited;
    drive_idle();
    waited = 0;
    while ((expected.size() != 0 || enc_expected.size() != 0) && waited < 4 * SLOW_LATENCY) begin
      drive_idle();
      waited++;
    end
    if (expected.size() != 0) fail($sformatf("%0d lines never left", expected.size()));
    if (enc_expected.size() != 0) fail($sformatf("%0d words never encoded", enc_expected.size()));
  endtask

  task automatic do_reset();
    rst_n             = 1'b0;
    ecc_if.ret_valid  = 1'b0;
    ecc_if.enc_valid  = 1'b0;
    ecc_if.ret        = '0;
    ecc_if.enc_data   = '0;
    mark_valid        = '0;
    mark_dev          = '0;
    ecc_if.mark_valid = '0;
    ecc_if.mark_dev   = '0;
    phy_rd_data       = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expected.delete();
    enc_expected.delete();
    enc_due.delete();
    last_slow = -1;
  endtask

  function automatic expect_t blank_expect();
    expect_t e;
    e.tag         = '0;
    e.rank        = 1'b0;
    e.lost        = 1'b0;
    e.status      = LS_CLEAN;
    e.mask        = '0;
    e.data        = '0;
    e.exact       = 1'b0;
    e.status_only = 1'b0;
    e.target      = 1'b0;
    e.due         = -1;
    e.what        = "";
    return e;
  endfunction

  function automatic expect_t exact(line_status_e status, logic [DEVICES-1:0] mask, line_t data);
    expect_t e;
    e = blank_expect();
    e.status = status;
    e.mask = mask;
    e.data = data;
    e.exact = 1'b1;
    return e;
  endfunction

  // Vectors from the Python reference
  word_t vec_mem[VEC_MAX*VEC_WORDS];
  int    vec_count;

  task automatic load_vectors();
    string path;
    int    fd;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/ecc_vectors.hex";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", test_name, path);
      $fatal(1);
    end
    $fclose(fd);
    for (int i = 0; i < VEC_MAX * VEC_WORDS; i++) vec_mem[i] = '0;
    $readmemh(path, vec_mem);
    vec_count = 0;
    while (vec_count < VEC_MAX && vec_mem[VEC_WORDS*vec_count][63:60] != 0) vec_count++;
    if (vec_count == 0) begin
      $display("FAIL %s: no vectors in %s", test_name, path);
      $fatal(1);
    end
  endtask

  function automatic int vec_kind(int n);
    return int'(vec_mem[VEC_WORDS*n][63:60]);
  endfunction

  function automatic int vec_category(int n);
    return int'(vec_mem[VEC_WORDS*n][59:52]);
  endfunction

  // Sends decode vector n, marked or not, and queues the reference outcome
  task automatic send_vector(int n, bit marked);
    logic    [63:0] header;
    logic           rank;
    int             mark;
    expect_t        e;
    header = vec_mem[VEC_WORDS*n][63:0];
    rank   = header[48];
    mark   = int'(header[47:44]);
    if (marked) begin
      e = exact(line_status_e'(header[25:24]), header[21:12], vec_mem[VEC_WORDS*n+3][LINE_W-1:0]);
      mark_valid[rank] = 1'b1;
      mark_dev[rank] = DEV_W'(mark);
    end else begin
      e = exact(line_status_e'(header[41:40]), header[37:28], vec_mem[VEC_WORDS*n+2][LINE_W-1:0]);
      mark_valid[rank] = 1'b0;
      mark_dev[rank] = DEV_W'(stim.rand_below(DEVICES));
    end
    e.what = $sformatf(" (vector %0d, category %0d, marked %0d)", n, vec_category(n), marked);
    // the other rank's mark must not matter
    mark_valid[!rank] = stim.rand_bit();
    mark_dev[!rank] = DEV_W'(stim.rand_below(16));
    send(vec_mem[VEC_WORDS*n+1], rank, 1'b0, header[41:40] != LS_CLEAN, e);
  endtask

  // Tests
  task automatic test_encode_vectors();
    int checked;
    checked = 0;
    for (int n = 0; n < vec_count; n++) begin
      if (vec_kind(n) != KIND_ENCODE) continue;
      if (stim.tb_encode(vec_mem[VEC_WORDS*n+1][LINE_W-1:0]) != vec_mem[VEC_WORDS*n+2]) begin
        fail($sformatf("testbench encoder differs from vector %0d", n));
      end
      if (stim.rand_below(4) == 0) drive_idle();
      @(negedge clk);
      ecc_if.ret_valid = 1'b0;
      ecc_if.enc_valid = 1'b1;
      ecc_if.enc_data  = vec_mem[VEC_WORDS*n+1][LINE_W-1:0];
      enc_expected.push_back(vec_mem[VEC_WORDS*n+2]);
      enc_due.push_back(cycle + 1);
      checked++;
    end
    drain();
    if (checked == 0) fail("no encode vectors");
    $display("  %0d encode vectors", checked);
  endtask

  // Random lines against the testbench encoder, which the vectors have checked
  task automatic test_encode_random();
    for (int n = 0; n < 3000; n++) begin
      line_t line;
      line = stim.next_line();
      if (stim.rand_below(4) == 0) drive_idle();
      @(negedge clk);
      ecc_if.ret_valid = 1'b0;
      ecc_if.enc_valid = 1'b1;
      ecc_if.enc_data  = line;
      enc_expected.push_back(stim.tb_encode(line));
      enc_due.push_back(cycle + 1);
    end
    drain();
    $display("  3000 random lines encoded");
  endtask

  task automatic test_decode_vectors();
    int checked[9];
    string summary;
    checked = '{default: 0};
    for (int pass = 0; pass < 2; pass++) begin
      for (int n = 0; n < vec_count; n++) begin
        if (vec_kind(n) != KIND_DECODE) continue;
        send_vector(n, stim.rand_bit());
        if (stim.rand_below(8) == 0) drive_idle();
        checked[vec_category(n)]++;
      end
    end
    drain();
    summary = "";
    foreach (checked[i]) summary = {summary, $sformatf(" %0d", checked[i])};
    $display("  decode vectors per category 0 to 8 (two passes, random marking):%s", summary);
    foreach (checked[i]) if (checked[i] == 0) fail($sformatf("no vectors in category %0d", i));
  endtask

  // Marks toggle every few cycles while lines stream. Each line must match the
  // reference for the mark state of its own input cycle.
  task automatic test_mark_in_flight();
    int sent;
    int hold;
    bit marked;
    sent   = 0;
    hold   = 0;
    marked = 1'b0;
    for (int round = 0; round < 8; round++) begin
      for (int n = 0; n < vec_count; n++) begin
        if (vec_kind(n) != KIND_DECODE || vec_category(n) != CAT_MARK_PLUS_ONE) continue;
        if (hold == 0) begin
          marked = !marked;
          hold   = 1 + stim.rand_below(4);
        end
        hold--;
        send_vector(n, marked);
        sent++;
      end
    end
    drain();
    if (sent == 0) fail("no marked-device vectors");
    $display("  %0d lines with the mark toggling", sent);
  endtask

  task automatic test_device_sweep();
    for (int dev = 0; dev < DEVICES; dev++) begin
      for (int rank = 0; rank < RANKS; rank++) begin
        for (int n = 0; n < 40; n++) begin
          line_t line;
          word_t good;
          word_t bad;
          bit    marked;
          line = stim.next_line();
          good = stim.tb_encode(line);
          bad  = good;
          for (int c = 0; c < 4; c++) begin
            for (int half = 0; half < 2; half++) begin
              if (stim.rand_bit()) bad = stim.flip_symbol(bad, c, stim.dev_power(dev, half));
            end
          end
          bad =
              stim.flip_symbol(bad, stim.rand_below(4), stim.dev_power(dev, int'(stim.rand_bit())));
          marked = (n % 4 == 3);
          mark_valid[rank] = marked;
          mark_dev[rank] = DEV_W'(dev);
          send(bad, 1'(rank), 1'b0, 1'b1, exact(LS_CORRECTED, DEVICES'(1) << dev, line));
          if (stim.rand_below(8) == 0) drive_idle();
        end
      end
    end
    drain();
  endtask

  task automatic test_two_symbols();
    int accepted;
    accepted = 0;
    for (int n = 0; n < 600; n++) begin
      line_t line;
      word_t good;
      word_t bad;
      logic rank;
      line_status_e status;
      line = stim.next_line();
      good = stim.tb_encode(line);
      bad  = good;
      for (int c = 0; c < 4; c++) begin
        int first;
        int second;
        // every fifth line keeps both errors of a codeword in one device
        if (n % 5 == 0) begin
          first  = stim.dev_power(n % DEVICES, 0);
          second = stim.dev_power(n % DEVICES, 1);
        end else begin
          first  = stim.rand_below(20);
          second = (first + 1 + stim.rand_below(19)) % 20;
        end
        bad = stim.flip_symbol(stim.flip_symbol(bad, c, first), c, second);
      end
      rank   = stim.rand_bit();
      status = stim.rule_status(good, bad, 1'b0, 0);
      accepted += int'(status == LS_CORRECTED);
      mark_valid[rank] = 1'b0;
      send(bad, rank, 1'b0, 1'b1, exact(status, stim.changed_devices(good, bad), line));
    end
    drain();
    $display("  600 lines with two symbol errors per codeword, %0d accepted by the line check",
             accepted);
  endtask

  task automatic test_mark_plus_one();
    for (int n = 0; n < 800; n++) begin
      line_t line;
      word_t good;
      word_t bad;
      logic  rank;
      int    mark;
      int    other;
      bit    spread;
      line   = stim.next_line();
      good   = stim.tb_encode(line);
      mark   = stim.rand_below(DEVICES);
      other  = (mark + 1 + stim.rand_below(DEVICES - 1)) % DEVICES;
      spread = (n % 4 == 0);
      bad    = stim.kill_device(good, mark);
      for (int c = 0; c < 4; c++) begin
        int dev;
        dev = other;
        if (spread) dev = (mark + 1 + stim.rand_below(DEVICES - 1)) % DEVICES;
        if (spread || stim.rand_below(4) != 0)
          bad = stim.flip_symbol(bad, c, stim.dev_power(dev, int'(stim.rand_bit())));
      end
      rank = stim.rand_bit();
      mark_valid[rank] = 1'b1;
      mark_dev[rank] = DEV_W'(mark);
      send(bad, rank, 1'b0, bad != good, exact(
           stim.rule_status(good, bad, 1'b1, mark), stim.changed_devices(good, bad), line));
    end
    drain();
  endtask

  task automatic test_mark_second_dead();
    for (int n = 0; n < 2000; n++) begin
      line_t   line;
      word_t   good;
      word_t   bad;
      logic    rank;
      int      mark;
      int      other;
      expect_t e;
      line = stim.next_line();
      good = stim.tb_encode(line);
      mark = stim.rand_below(DEVICES);
      other = (mark + 1 + stim.rand_below(DEVICES - 1)) % DEVICES;
      bad = stim.kill_device(stim.kill_device(good, mark), other);
      rank = stim.rand_bit();
      mark_valid[rank] = 1'b1;
      mark_dev[rank] = DEV_W'(mark);
      e = exact(LS_POISONED, '0, line);
      e.exact = 1'b0;
      e.status_only = 1'b1;
      send(bad, rank, 1'b0, 1'b1, e);
    end
    drain();
  endtask

  task automatic test_mark_alias();
    for (int n = 0; n < 1000; n++) begin
      line_t   line;
      word_t   bad;
      logic    rank;
      int      mark;
      expect_t e;
      line = stim.next_line();
      mark = stim.rand_below(DEVICES);
      bad = stim.kill_device(stim.tb_encode(line), mark);
      bad = stim.alias_pair(bad, stim.rand_below(4), mark);
      rank = stim.rand_bit();
      mark_valid[rank] = 1'b1;
      mark_dev[rank] = DEV_W'(mark);
      e = exact(LS_POISONED, '0, line);
      e.exact = 1'b0;
      e.status_only = 1'b1;
      send(bad, rank, 1'b0, 1'b1, e);
    end
    drain();
  endtask

  task automatic test_lost_lines();
    for (int n = 0; n < 1000; n++) begin
      line_t line;
      word_t good;
      word_t bad;
      logic  rank;
      int    dev;
      line = stim.next_line();
      good = stim.tb_encode(line);
      rank = stim.rand_bit();
      dev = stim.rand_below(DEVICES);
      bad = stim.rand_bit() ? stim.flip_symbol(good, stim.rand_below(4), stim.dev_power(dev, 0)) :
          good;
      mark_valid[rank] = stim.rand_bit();
      mark_dev[rank] = DEV_W'(stim.rand_below(DEVICES));
      if (stim.rand_below(4) == 0) begin
        send(bad, rank, 1'b1, bad != good, exact(LS_POISONED, '0, '0));
      end else begin
        send(bad, rank, 1'b0, bad != good, exact(
             bad != good ? LS_CORRECTED : LS_CLEAN, stim.changed_devices(good, bad), line));
      end
      if (stim.rand_below(4) == 0) drive_idle();
    end
    drain();
  endtask

  // Clean and corrected lines mixed with gaps; send() checks the exact exit cycle
  task automatic test_order_mix();
    int gaps;
    for (int n = 0; n < 3000; n++) begin
      line_t line;
      word_t good;
      word_t bad;
      logic  rank;
      line = stim.next_line();
      good = stim.tb_encode(line);
      bad  = good;
      if (stim.rand_below(8) == 0)
        bad = stim.flip_symbol(good, stim.rand_below(4), stim.rand_below(20));
      rank = stim.rand_bit();
      mark_valid[rank] = 1'b0;
      send(bad, rank, 1'b0, bad != good, exact(
           bad != good ? LS_CORRECTED : LS_CLEAN, stim.changed_devices(good, bad), line));
      gaps = (stim.rand_below(4) == 0) ? stim.rand_below(8) : 0;
      repeat (gaps) drive_idle();
    end
    drain();
  endtask

  // Reset with lines in flight: none of them may come out afterwards
  task automatic test_reset_in_flight();
    for (int round = 0; round < 20; round++) begin
      int burst;
      burst = 1 + stim.rand_below(12);
      for (int n = 0; n < burst; n++) begin
        line_t line;
        word_t good;
        word_t bad;
        line = stim.next_line();
        good = stim.tb_encode(line);
        bad  = good;
        if (stim.rand_bit()) bad = stim.flip_symbol(good, stim.rand_below(4), stim.rand_below(20));
        send(bad, stim.rand_bit(), 1'b0, bad != good, exact(
             bad != good ? LS_CORRECTED : LS_CLEAN, stim.changed_devices(good, bad), line));
      end
      @(negedge clk);
      do_reset();
      repeat (SLOW_LATENCY + 2) drive_idle();
      for (int n = 0; n < 20; n++) begin
        line_t line;
        line = stim.next_line();
        send(stim.tb_encode(line), stim.rand_bit(), 1'b0, 1'b0, exact(LS_CLEAN, '0, line));
      end
      drain();
    end
  endtask

  // Balance and window properties of the data LFSR over one period
  task automatic test_msequence();
    bit                     seen   [int];
    int                     ones;
    int                     period;
    logic [LFSR_DEGREE-1:0] window;
    logic [LFSR_DEGREE-1:0] start;
    period = (1 << LFSR_DEGREE) - 1;
    start  = stim.lfsr;
    ones   = 0;
    window = '0;
    for (int i = 0; i < period + LFSR_DEGREE - 1; i++) begin
      logic bit_out;
      bit_out = stim.lfsr_step();
      if (i < period) ones += int'(bit_out);
      window = {window[LFSR_DEGREE-2:0], bit_out};
      if (i >= LFSR_DEGREE - 1) begin
        if (seen.exists(int'(window))) fail($sformatf("window %h seen twice", window));
        seen[int'(window)] = 1'b1;
      end
    end
    if (seen.exists(0)) fail("all-zero window");
    if (seen.num() != period)
      fail($sformatf("%0d distinct windows, expected %0d", seen.num(), period));
    if (ones != (period + 1) / 2) fail($sformatf("%0d ones in a period of %0d", ones, period));
    stim.lfsr = start;
    for (int i = 0; i < period; i++) void'(stim.lfsr_step());
    if (stim.lfsr != start) fail("state does not return after one period");
    $display("  LFSR octal 4000011: period %0d, %0d ones, %0d distinct non-zero windows", period,
             ones, seen.num());
  endtask

  // Target 4: random three-device corruption, silent miscorrections counted
  task automatic test_target4(bit marked);
    string mode;
    string counts;
    string tally;
    target_lines = 0;
    target_silent = 0;
    target_poisoned = 0;
    target_corrected = 0;
    target_clean = 0;
    for (int n = 0; n < TARGET4_LINES; n++) begin
      line_t   line;
      word_t   bad;
      logic    rank;
      int      dev  [3];
      expect_t e;
      line   = stim.next_line();
      bad    = stim.tb_encode(line);
      dev[0] = stim.rand_below(DEVICES);
      dev[1] = (dev[0] + 1 + stim.rand_below(DEVICES - 1)) % DEVICES;
      do dev[2] = stim.rand_below(DEVICES); while (dev[2] == dev[0] || dev[2] == dev[1]);
      for (int k = 0; k < 3; k++) bad = stim.kill_device(bad, dev[k]);
      rank = stim.rand_bit();
      mark_valid = '0;
      if (marked) begin
        mark_valid[rank] = 1'b1;
        mark_dev[rank]   = DEV_W'(dev[stim.rand_below(3)]);
      end
      e = blank_expect();
      e.data = line;
      e.target = 1'b1;
      send(bad, rank, 1'b0, 1'b1, e);
    end
    drain();
    if (marked) mode = "marked: one of the three devices marked";
    else mode = "unmarked: no device marked";
    counts = $sformatf(
        "%0d lines with three devices corrupted, %0d silently miscorrected",
        target_lines,
        target_silent
    );
    tally = $sformatf(
        "(limit: fewer than %0d), %0d poisoned, %0d corrected, %0d clean",
        TARGET4_LIMIT,
        target_poisoned,
        target_corrected,
        target_clean
    );
    $display("TARGET 4 %s, %s %s, all through the RTL decoder", mode, counts, tally);
    if (target_lines != TARGET4_LINES) fail("not every line was counted");
    if (target_silent >= TARGET4_LIMIT) fail("silent miscorrections at or above the limit");
  endtask

  initial begin
    longint budget;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ecc_decode_vectors";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    stim = new(seed);
    errors = 0;
    lines_checked = 0;
    words_checked = 0;
    next_tag = '0;
    cycle = 0;
    budget = 200_000;
    if (test_name == "ecc_target4_unmarked" || test_name == "ecc_target4_marked") begin
      budget = 2 * longint'(TARGET4_LINES);
    end
    watchdog_limit = budget;
    cfg_if.cfg = '0;
    do_reset();
    case (test_name)
      "ecc_encode_vectors": begin
        load_vectors();
        test_encode_vectors();
      end
      "ecc_encode_random":    test_encode_random();
      "ecc_decode_vectors": begin
        load_vectors();
        test_decode_vectors();
      end
      "ecc_mark_in_flight": begin
        load_vectors();
        test_mark_in_flight();
      end
      "ecc_device_sweep":     test_device_sweep();
      "ecc_two_symbols":      test_two_symbols();
      "ecc_mark_plus_one":    test_mark_plus_one();
      "ecc_mark_second_dead": test_mark_second_dead();
      "ecc_mark_alias":       test_mark_alias();
      "ecc_lost_lines":       test_lost_lines();
      "ecc_order_mix":        test_order_mix();
      "ecc_reset_in_flight":  test_reset_in_flight();
      "ecc_msequence":        test_msequence();
      "ecc_target4_unmarked": test_target4(1'b0);
      "ecc_target4_marked":   test_target4(1'b1);
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    if (errors == 0) begin
      $display("PASS %s (seed %0d, %0d lines decoded, %0d words encoded)", test_name, seed,
               lines_checked, words_checked);
      $finish;
    end else begin
      $display("FAIL %s (seed %0d): %0d errors", test_name, seed, errors);
      $fatal(1);
    end
  end

endmodule
