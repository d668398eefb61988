// A second W beat to a line in every cycle from four before to four after its WR's broadcast

// Quiet start for the write-path tests: refresh, RFM, DRFM and the sampler are turned off after
// recovery, so that no maintenance moves a WR and the scheduler bounds need no maintenance term
task automatic wr_quiet_start();
  start();
  wait_recovered();
  set_refresh(0, 0, ref_postpone);
  set_ctrl_bit(CTRL_RFM_ENABLE, 0);
  set_ctrl_bit(CTRL_DRFM_ENABLE, 0);
  set_ctrl_bit(CTRL_SAMPLER_ENABLE, 0);
endtask

// The DRAM holds the line as the reference model has it
task automatic wr_check_line(line_t line, string what);
  data_t     expected;
  data_t     stored;
  dram_loc_t loc = line_to_loc(line);
  if (!model.known(line, expected)) begin
    fail($sformatf("%s: line 0x%07h has no single expected value in the model", what, line));
    return;
  end
  stored = raw_to_data(u_dram.peek(loc.rank, loc.bank, loc.row, loc.col));
  if (stored != expected)
    fail($sformatf("%s: line 0x%07h holds other data in the DRAM model (bytes 0x%016h differ)",
                   what, line, model.byte_diff(stored, expected)));
endtask

// A full write W1 to a fresh line of an idle bank is followed by a write W2 to the same line,
// full or partial, whose W handshake is aimed at an offset from the cycle in which W1's WR is
// on the PHY command slot. That cycle is the broadcast cycle, and it is the inclusive cutoff
// for beats (Ordering contract), so W2 coalesces into W1's WR at offsets up to 0 and takes a
// WR of its own from offset 1. Either way the line ends with W2 over W1, checked in the DRAM
// and by a read after W2's B response. The delay from W1's handshake to its WR is measured
// first and then followed from trial to trial.
localparam int WR_CUTOFF_SPAN = 4;

task automatic test_wr_cutoff_sweep();
  localparam int unsigned CALIBRATION = 3;
  localparam int unsigned TRIALS = 300;
  localparam int unsigned HITS = 3;
  localparam int unsigned OFFSETS = 2 * WR_CUTOFF_SPAN + 1;
  int unsigned reached    [OFFSETS];
  int unsigned one_wr     [OFFSETS];
  int unsigned two_wrs    [OFFSETS];
  int unsigned partials   [OFFSETS];
  int          delay = 0;
  int          lead = 2;
  int unsigned trials = 0;
  int unsigned outside = 0;
  string       summary = "";

  watchdog_limit = 600_000;
  wr_quiet_start();
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;
  foreach (reached[o]) begin
    reached[o] = 0;
    one_wr[o] = 0;
    two_wrs[o] = 0;
    partials[o] = 0;
  end

  // W1 handshake to its WR, and hand-over to handshake of a lone write
  for (int unsigned n = 0; n < CALIBRATION; n++) begin
    line_t line = make_line(n % 2, (5 * n + 3) % BANKS_PER_RANK, 900 + n, n);
    longint unsigned handed = cycle;
    longint unsigned accept;
    longint unsigned wr;
    write_line(8'h01, line, random_data());
    wait_w_handshake(accept);
    wait_host_idle();
    wr = u_mon.first_wr_after(line, accept);
    if (wr == 0) begin
      fail($sformatf("no WR of line 0x%07h after its W beat", line));
      return;
    end
    delay = int'(wr - accept);
    lead = int'(accept - handed);
  end
  $display("wr_cutoff_sweep: W handshake to WR %0d cycles, hand-over to W handshake %0d cycles",
           delay, lead);

  for (int unsigned n = 0; n < TRIALS && !verdict_given; n++) begin
    line_t           line = make_line(n % 2, (7 * n + 1) % BANKS_PER_RANK, 1000 + n, (11 * n) % 128);
    bit              full = (n % 3 == 0);
    int              aim = -WR_CUTOFF_SPAN;
    int              offset;
    int              present_offset;
    int unsigned     wrs;
    int unsigned     from;
    int              wait_for;
    longint unsigned accept;
    longint unsigned second_accept;
    longint unsigned present;
    longint unsigned wr;
    bit              done = 1;

    // Aim at the offset reached least so far
    foreach (reached[o]) if (reached[o] < HITS) done = 0;
    if (done) break;
    foreach (reached[o]) if (reached[o] < reached[aim+WR_CUTOFF_SPAN]) aim = o - WR_CUTOFF_SPAN;
    trials++;

    write_line(8'h01, line, random_data());
    wait_w_handshake(accept);
    wait_for = delay + aim - lead;
    if (wait_for > 0) wait_cycles(wait_for);
    from = u_sb.w_holds.size();
    write_line(8'h02, line, random_data(), full ? STRB_FULL : random_strb());
    wait_w_handshake(second_accept);
    wait_quiet();
    read_line(8'h03, line);
    wait_host_idle();

    wr = u_mon.first_wr_after(line, accept);
    if (wr == 0) begin
      fail($sformatf("no WR of line 0x%07h after W1", line));
      break;
    end
    present = second_accept;
    for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
    if (u_sb.w_holds[i].line == line) present = u_sb.w_holds[i].present;
    offset = int'(second_accept) - int'(wr);
    present_offset = int'(present) - int'(wr);
    wrs = u_mon.writes_of(line);
    wr_check_line(line, $sformatf("W2 accepted %0d cycles from W1's WR", offset));

    if (offset >= -WR_CUTOFF_SPAN && offset <= WR_CUTOFF_SPAN) begin
      int unsigned index = offset + WR_CUTOFF_SPAN;
      reached[index]++;
      if (!full) partials[index]++;
      if (wrs == 1) one_wr[index]++;
      else two_wrs[index]++;
    end else begin
      outside++;
    end

    // One WR up to the cutoff, a second one after it
    if (offset <= 0 && wrs != 1)
      fail($sformatf(
           "line 0x%07h: W2 accepted %0d cycles from W1's WR, at or before the cutoff, and the line took %0d WRs",
           line, offset, wrs));
    if (offset > 0 && wrs != 2)
      fail($sformatf(
           "line 0x%07h: W2 accepted %0d cycles after W1's WR, past the cutoff, and the line took %0d WRs",
           line, offset, wrs));

    // Follow the drift of the WR delay from where W2 was first presented
    delay -= present_offset - aim;
  end
  wait_host_idle();
  check_backdoor();

  foreach (reached[o])
  summary = {
    summary,
    $sformatf(" %0d:%0d(%0d partial, %0d one WR)", o - WR_CUTOFF_SPAN, reached[o], partials[o], one_wr[o])
  };
  $display("RESULT wr_cutoff_sweep: %0d trials, %0d outside the span; W2 accepted at offset:trials%s",
           trials, outside, summary);
  foreach (reached[o])
  if (reached[o] == 0)
    fail($sformatf("no W2 was accepted %0d cycles from W1's WR in %0d trials", o - WR_CUTOFF_SPAN,
                   trials));
endtask
