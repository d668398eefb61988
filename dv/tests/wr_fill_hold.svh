// A beat coalesced at the cutoff waits at the write port behind merge fills of other slots

// Each round hands over four partial writes P to idle banks of rank 1, then after a swept
// delay a full write W1 to line L of rank 0, and a second write W2 to L aimed one cycle before
// or in the cycle of W1's WR on the PHY (design review R122). W2 is inside the cutoff there, so
// it must coalesce into W1's WR and the DRAM must get its bytes, while the merge reads of the P
// lines return around it and their fills take the write-queue write port. We log the
// read-data valids of the merge reads against W2's handshake, and a round reaches the case
// when W2 coalesced one cycle before or in the WR's cycle and a merge read returned from two
// cycles before to one after W2's handshake, so that its fill falls on the cycles in which
// W2's bytes go to the RAM (the fast path of the decoder takes two cycles). The fill timing
// inside the host is not visible at the ports, so the window is wider than the one cycle that
// matters.
task automatic test_wr_fill_hold();
  localparam int unsigned CALIBRATION = 3;
  localparam int unsigned TRIALS = 160;
  localparam int unsigned SHIFTS = 24;
  localparam int unsigned MIN_REACHED = 4;
  int              delay = 0;
  int              lead = 2;
  int unsigned     reached = 0;
  int unsigned     in_cutoff = 0;
  int unsigned     coalesced = 0;
  int unsigned     near_valids[8];
  longint unsigned valids[$];
  bit              watch = 1;

  watchdog_limit = 900_000;
  wr_quiet_start();
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;
  foreach (near_valids[i]) near_valids[i] = 0;

  fork
    while (watch) begin
      @(posedge clk);
      if (phy_rd_valid) valids.push_back(cycle);
    end
  join_none

  for (int unsigned n = 0; n < CALIBRATION; n++) begin
    line_t line = make_line(0, (5 * n + 2) % BANKS_PER_RANK, 1700 + n, n);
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

  for (int unsigned n = 0; n < TRIALS && !verdict_given; n++) begin
    line_t           line = make_line(0, (7 * n + 3) % BANKS_PER_RANK, 1800 + n, (9 * n) % 128);
    int              aim = -int'(n % 2);
    int unsigned     shift = 6 + (n / 2) % SHIFTS;
    bit              full = (n % 4 == 1);
    int unsigned     from;
    int              offset;
    int              present_offset;
    int              wait_for;
    bit              near = 0;
    longint unsigned accept;
    longint unsigned second_accept;
    longint unsigned present;
    longint unsigned wr;

    valids.delete();
    for (int unsigned p = 0; p < 4; p++)
    write_line(8'h05, make_line(1, (8 * p + n) % BANKS_PER_RANK, 2600 + 4 * n + p, (3 * n + p) % 128),
               random_data(), random_strb());
    while (u_axi.w_queue.size() != 0 || u_axi.wvalid) @(posedge clk);
    wait_cycles(shift);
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
    wr_check_line(line, $sformatf("W2 accepted %0d cycles from W1's WR behind merge fills", offset));
    if (offset <= 0 && u_mon.writes_of(line) != 1)
      fail($sformatf("line 0x%07h: W2 accepted %0d cycles from W1's WR and the line took %0d WRs",
                     line, offset, u_mon.writes_of(line)));

    if (offset == -1 || offset == 0) begin
      in_cutoff++;
      if (u_mon.writes_of(line) == 1) coalesced++;
      foreach (valids[i]) begin
        int relative = int'(valids[i]) - int'(second_accept);
        if (relative >= -4 && relative <= 3) near_valids[relative+4]++;
        if (relative >= -2 && relative <= 1) near = 1;
      end
      if (near && u_mon.writes_of(line) == 1) reached++;
    end
    delay -= present_offset - aim;
  end
  watch = 0;
  wait_host_idle();
  check_backdoor();

  $display("RESULT wr_fill_hold: %0d rounds with W2 one cycle before or in the WR's cycle, %0d of them coalesced, %0d with a merge return from 2 before to 1 after W2; merge returns at W2 -4 to +3: %0d %0d %0d %0d %0d %0d %0d %0d",
           in_cutoff, coalesced, reached, near_valids[0], near_valids[1], near_valids[2],
           near_valids[3], near_valids[4], near_valids[5], near_valids[6], near_valids[7]);
  if (reached < MIN_REACHED)
    fail($sformatf("only %0d rounds put a coalesced W2 at the cutoff beside a merge return, %0d needed",
                   reached, MIN_REACHED));
endtask
