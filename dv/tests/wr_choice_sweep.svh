// A W beat to a line in every cycle around the choice of the line's WR

// A full write W1 to a line of an idle bank is followed by a second write W2 to the same line,
// partial or full, presented at a chosen offset from the cycle W1's WR appears at the PHY. The
// delay from W1's handshake to its WR is measured on the first trials, and each offset from
// WR_CHOICE_EARLY before to WR_CHOICE_LATE after is then tried until it has been hit with both
// kinds of W2 or the trials run out. Every line must read back W2 over W1, and the DRAM must
// hold it at the end.
//
// The first phase leaves write-queue slots free. The second phase fills every slot ahead of
// W1 with row-miss writes to one bank of the other rank and aims W2 from 9 to 2 cycles before
// a WR at a fixed delay. At 6 and 5 cycles before the WR, W2 finds every slot in use, and it
// must still be accepted in the cycle it is first presented and be carried by W1's WR, because
// a beat to a line with an unissued slot coalesces and needs no free slot. The queue counts as
// full where W1 and the fillers whose WR is later than W2's first cycle hold every slot.
//
// A third phase lets the merge result of another line land near W2. A partial write P to an
// idle bank of rank 1 goes first, and W1 follows it by a delay that is swept, so that the merge
// fill of P's slot falls on some cycle around W1's choice while W2 is aimed at -6. In every
// second trial a full write Z to a third line is presented just ahead of W2, so that Z's RAM
// write can wait behind the fill while W2 is on the channel. W2 counts there when it is first
// presented at -6 or -5, held for at least one cycle, and still carried by W1's WR.
localparam int WR_CHOICE_EARLY = 10;
localparam int WR_CHOICE_LATE = 6;
localparam int WR_CHOICE_FULL_FIRST = -6;
localparam int WR_CHOICE_FULL_LAST = -5;
localparam int WR_CHOICE_MERGE_FIRST = 6;
localparam int WR_CHOICE_MERGE_SPAN = 24;
localparam int unsigned WR_CHOICE_QUEUE_LINES = 32;

task automatic test_wr_choice_sweep();
  localparam int unsigned CALIBRATION = 4;
  localparam int unsigned TRIALS = 240;
  localparam int unsigned FULL_CALIBRATION = 2;
  localparam int unsigned FULL_TRIALS = 50;
  int              delay = 0;
  int unsigned     lead = 2;
  int unsigned     hits[WR_CHOICE_EARLY + WR_CHOICE_LATE + 1][2];
  int unsigned     coalesced = 0;
  int unsigned     wrs = 0;
  int unsigned     missing = 0;
  int unsigned     trial;
  line_t           lines[$];
  line_t           fillers[$];
  int              full_delay = 0;
  int unsigned     full_fillers = 34;
  int unsigned     full_hits[WR_CHOICE_FULL_LAST - WR_CHOICE_FULL_FIRST + 1][2];
  int unsigned     full_trials = 0;
  int unsigned     full_early = 0;
  int unsigned     merge_hits[WR_CHOICE_FULL_LAST - WR_CHOICE_FULL_FIRST + 1][2];
  int unsigned     merge_trials = 0;
  int unsigned     merge_early = 0;
  int              merge_delay = 0;
  int              merge_fill = 0;
  string           merge_aims = "";

  void'($value$plusargs("WR_CHOICE_FILLERS=%d", full_fillers));
  watchdog_limit = 900_000;
  start();
  wait_recovered();
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;
  foreach (hits[o, k]) hits[o][k] = 0;
  foreach (full_hits[o, k]) full_hits[o][k] = 0;
  foreach (merge_hits[o, k]) merge_hits[o][k] = 0;

  // W1 handshake to its WR at the PHY, and hand-over to handshake of a lone write
  for (trial = 0; trial < CALIBRATION; trial++) begin
    line_t line = make_line(trial % 2, (5 * trial + 3) % BANKS_PER_RANK, 700 + trial, trial);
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
    lines.push_back(line);
  end
  $display("wr_choice_sweep: W handshake to WR %0d cycles, hand-over to W handshake %0d cycles",
           delay, lead);

  for (int unsigned n = 0; n < TRIALS && !verdict_given; n++) begin
    int          target = -WR_CHOICE_EARLY + int'(n % (WR_CHOICE_EARLY + WR_CHOICE_LATE + 1));
    bit          full = 1'((n / (WR_CHOICE_EARLY + WR_CHOICE_LATE + 1)) % 2);
    line_t       line = make_line(n % 2, (5 * n + 3) % BANKS_PER_RANK, 800 + n, (7 * n) % 128);
    int unsigned from;
    int          wait_for;
    int          offset;
    longint unsigned accept;
    longint unsigned present;
    longint unsigned second_accept;
    longint unsigned wr;

    if (hits[target+WR_CHOICE_EARLY][full] != 0) continue;
    trial++;
    lines.push_back(line);
    write_line(8'h01, line, random_data());
    wait_w_handshake(accept);

    // W2 is presented about lead cycles after it is handed to the BFM
    wait_for = delay + target - int'(lead);
    if (wait_for > 0) wait_cycles(wait_for);
    from = u_sb.w_holds.size();
    write_line(8'h02, line, random_data(), full ? STRB_FULL : random_strb());
    wait_w_handshake(second_accept);
    wait_host_idle();
    read_line(8'h03, line);
    wait_host_idle();

    wr = u_mon.first_wr_after(line, accept);
    present = second_accept;
    for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
      if (u_sb.w_holds[i].line == line) present = u_sb.w_holds[i].present;
    if (wr == 0) begin
      missing++;
      continue;
    end
    offset = int'(present) - int'(wr);
    if (offset >= -WR_CHOICE_EARLY && offset <= WR_CHOICE_LATE) hits[offset+WR_CHOICE_EARLY][full]++;

    // Follow the drift of the WR delay
    delay -= offset - target;
    if (u_mon.writes_of(line) == 1) coalesced++;
    if (u_mon.writes_of(line) < 1 || u_mon.writes_of(line) > 2)
      fail($sformatf("line 0x%07h took %0d WRs for two writes", line, u_mon.writes_of(line)));
  end
  wait_host_idle();

  // Full write queue: W1's handshake to its WR, then W2 aimed from 9 to 2 cycles before it
  for (int unsigned n = 0; n < FULL_TRIALS && !verdict_given; n++) begin
    int          target = (n < FULL_CALIBRATION) ? -12 : -9 + int'((n / 2) % 8);
    bit          full = 1'(n % 2);
    line_t       line = make_line(0, (3 * n + 1) % 16, 2000 + n, (5 * n) % 128);
    int unsigned from;
    int unsigned unissued;
    line_t       trial_fillers[$];
    longint unsigned start;
    int          wait_for;
    int          offset;
    longint unsigned accept;
    longint unsigned present;
    longint unsigned second_accept;
    longint unsigned wr;

    if (n >= FULL_CALIBRATION && full_hits[0][0] != 0 && full_hits[0][1] != 0 &&
        full_hits[1][0] != 0 && full_hits[1][1] != 0)
      break;
    lines.push_back(line);
    start = cycle;
    for (int unsigned f = 0; f < full_fillers; f++) begin
      line_t filler = make_line(1, 21, 3000 + 2 * n * full_fillers + f, f % 128);
      lines.push_back(filler);
      fillers.push_back(filler);
      trial_fillers.push_back(filler);
      write_line(8'h04, filler, random_data());
    end
    write_line(8'h01, line, random_data());
    do wait_w_handshake(accept); while (u_sb.w_holds[u_sb.w_holds.size()-1].line != line);

    wait_for = full_delay + target - int'(lead);
    if (wait_for > 0) wait_cycles(wait_for);
    from = u_sb.w_holds.size();
    write_line(8'h02, line, random_data(), full ? STRB_FULL : random_strb());
    wait_w_handshake(second_accept);
    wait_host_idle(40_000);
    read_line(8'h03, line);
    wait_host_idle();

    wr = u_mon.first_wr_after(line, accept);
    present = second_accept;
    for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
      if (u_sb.w_holds[i].line == line) present = u_sb.w_holds[i].present;
    if (wr == 0) begin
      missing++;
      continue;
    end
    offset = int'(present) - int'(wr);
    if (n < FULL_CALIBRATION) full_delay = int'(wr - accept);
    full_trials++;
    unissued = 0;
    foreach (trial_fillers[f]) begin
      longint unsigned filler_wr = u_mon.first_wr_after(trial_fillers[f], start);
      if (filler_wr == 0 || filler_wr > present) unissued++;
    end
    $display("wr_choice_sweep: full queue, %s W2 aimed at %0d, W1 accepted %0d, W2 presented %0d and accepted %0d, WR %0d, offset %0d, %0d fillers unissued at W2, %0d WRs of the line",
             full ? "full" : "partial", target, accept, present, second_accept, wr, offset,
             unissued, u_mon.writes_of(line));

    // W2 counts where every slot was in use when it was presented, it was accepted at once
    // and W1's WR carried it. A W2 accepted two or more cycles before that WR is past no
    // cutoff, so a second WR of the line breaks the Ordering contract.
    if (second_accept + 2 <= wr && u_mon.writes_of(line) != 1)
      fail($sformatf("line 0x%07h: W2 accepted %0d cycles before W1's WR took a WR of its own",
                     line, wr - second_accept));
    if (offset >= WR_CHOICE_FULL_FIRST && offset <= WR_CHOICE_FULL_LAST) begin
      if (second_accept == present && u_mon.writes_of(line) == 1 &&
          unissued + 1 >= WR_CHOICE_QUEUE_LINES)
        full_hits[offset-WR_CHOICE_FULL_FIRST][full]++;
      else
        full_early++;
    end
    if (u_mon.writes_of(line) < 1 || u_mon.writes_of(line) > 2)
      fail($sformatf("line 0x%07h took %0d WRs for two writes", line, u_mon.writes_of(line)));
  end
  wait_host_idle();

  // Merge fill of another line: P's merge RD follows its handshake by merge_fill cycles, W1's WR
  // its own by merge_delay, and W1 is sent so that the WR lands WR_CHOICE_MERGE_SPAN cycles from
  // WR_CHOICE_MERGE_FIRST on after P's merge RD plus its read latency, with and without Z ahead
  // of W2. The fill held W2 at -6 where the WR came about 35 cycles after the merge RD.
  for (int unsigned n = 0; n < 4 * WR_CHOICE_MERGE_SPAN + 2 && !verdict_given; n++) begin
    bit              full = 1'(n % 2);
    bit              lead_beat = 1'((n / 2) % 2);
    int              shift = (n < 2) ? 0 : int'((n - 2) / 4) + WR_CHOICE_MERGE_FIRST;
    line_t           partial_line = make_line(1, 25 + n % 6, 4000 + n, (3 * n) % 128);
    line_t           line = make_line(0, 9 + n % 6, 4100 + n, (5 * n) % 128);
    line_t           third_line = make_line(1, 17 + n % 4, 4200 + n, (7 * n) % 128);
    int unsigned     from;
    int              wait_for;
    int              offset;
    longint unsigned partial_accept;
    longint unsigned accept;
    longint unsigned present;
    longint unsigned second_accept;
    longint unsigned wr;
    longint unsigned merge_rd;

    if (n >= 2 && merge_hits[0][0] != 0 && merge_hits[0][1] != 0) break;
    lines.push_back(partial_line);
    lines.push_back(line);
    write_line(8'h05, partial_line, random_data(), random_strb());
    wait_w_handshake(partial_accept);

    // The first two trials measure both delays with W1 well clear of P and no W2
    wait_for = (n < 2) ? 60 : merge_fill + int'(rd_latency) + shift - merge_delay - int'(lead);
    if (wait_for > 0) wait_cycles(wait_for);
    write_line(8'h01, line, random_data());
    wait_w_handshake(accept);
    if (n < 2) begin
      wait_host_idle();
      wr = u_mon.first_wr_after(line, accept);
      merge_rd = u_mon.first_rd_after(partial_line, partial_accept);
      if (wr == 0 || merge_rd == 0) begin
        fail($sformatf("no WR of line 0x%07h or no merge RD of line 0x%07h", line, partial_line));
        break;
      end
      merge_delay = int'(wr - accept);
      merge_fill = int'(merge_rd - partial_accept);
      continue;
    end
    wait_for = merge_delay + WR_CHOICE_FULL_FIRST - int'(lead) - int'(lead_beat);
    if (wait_for > 0) wait_cycles(wait_for);
    from = u_sb.w_holds.size();
    if (lead_beat) begin
      lines.push_back(third_line);
      write_line(8'h06, third_line, random_data());
    end
    write_line(8'h02, line, random_data(), full ? STRB_FULL : random_strb());
    do wait_w_handshake(second_accept); while (u_sb.w_holds[u_sb.w_holds.size()-1].line != line);
    wait_host_idle();
    read_line(8'h03, line);
    read_line(8'h03, partial_line);
    wait_host_idle();

    wr = u_mon.first_wr_after(line, accept);
    merge_rd = u_mon.first_rd_after(partial_line, partial_accept);
    present = second_accept;
    for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
      if (u_sb.w_holds[i].line == line) present = u_sb.w_holds[i].present;
    if (wr == 0 || merge_rd == 0) begin
      missing++;
      continue;
    end
    offset = int'(present) - int'(wr);
    merge_trials++;
    merge_aims = {merge_aims, $sformatf(" %0d:%0d%s%s", int'(wr) - int'(merge_rd), offset,
                                        (second_accept > present) ? $sformatf("h%0d", second_accept - present) : "",
                                        lead_beat ? "z" : "")};
    if (offset >= WR_CHOICE_FULL_FIRST && offset <= WR_CHOICE_FULL_LAST &&
        second_accept > present && second_accept <= wr && u_mon.writes_of(line) == 1)
      merge_hits[offset-WR_CHOICE_FULL_FIRST][full]++;
    else if (offset >= WR_CHOICE_FULL_FIRST && offset <= WR_CHOICE_FULL_LAST)
      merge_early++;
    if (u_mon.writes_of(line) < 1 || u_mon.writes_of(line) > 2)
      fail($sformatf("line 0x%07h took %0d WRs for two writes", line, u_mon.writes_of(line)));
  end
  u_sb.w_hold_log = 0;
  wait_host_idle();
  check_backdoor();
  foreach (lines[i]) wrs += u_mon.writes_of(lines[i]);

  begin
    string partial_list = "";
    string full_list = "";
    int unsigned unhit = 0;
    string full_list_queue = "";
    for (int o = -WR_CHOICE_EARLY; o <= WR_CHOICE_LATE; o++) begin
      partial_list = {partial_list, $sformatf(" %0d:%0d", o, hits[o+WR_CHOICE_EARLY][0])};
      full_list = {full_list, $sformatf(" %0d:%0d", o, hits[o+WR_CHOICE_EARLY][1])};
      if ((hits[o+WR_CHOICE_EARLY][0] == 0 || hits[o+WR_CHOICE_EARLY][1] == 0) &&
          (o < WR_CHOICE_FULL_FIRST || o > WR_CHOICE_FULL_LAST))
        unhit++;
    end
    for (int o = WR_CHOICE_FULL_FIRST; o <= WR_CHOICE_FULL_LAST; o++) begin
      full_list_queue = {full_list_queue, $sformatf(" %0d:%0d/%0d", o,
                         full_hits[o-WR_CHOICE_FULL_FIRST][0], full_hits[o-WR_CHOICE_FULL_FIRST][1])};
      if ((full_hits[o-WR_CHOICE_FULL_FIRST][0] == 0 && merge_hits[o-WR_CHOICE_FULL_FIRST][0] == 0) ||
          (full_hits[o-WR_CHOICE_FULL_FIRST][1] == 0 && merge_hits[o-WR_CHOICE_FULL_FIRST][1] == 0))
        unhit++;
    end
    $display("RESULT wr_choice_sweep: %0d trials, %0d pairs coalesced into one WR, %0d WRs, %0d trials with no WR after W1",
             trial, coalesced, wrs, missing);
    $display("RESULT wr_choice_sweep: W2 first presented less W1's WR cycle, partial W2 (offset:trials):%s",
             partial_list);
    $display("RESULT wr_choice_sweep: the same, full W2:%s", full_list);
    $display("RESULT wr_choice_sweep: full write queue, %0d trials, W2 presented 6 or 5 cycles before W1's WR with every slot in use, accepted at once and carried by the WR (offset:partial/full):%s, %0d more W2 presented there with a slot free or a hold",
             full_trials, full_list_queue, full_early);
    begin
      string merge_list = "";
      for (int o = WR_CHOICE_FULL_FIRST; o <= WR_CHOICE_FULL_LAST; o++)
        merge_list = {merge_list, $sformatf(" %0d:%0d/%0d", o,
                      merge_hits[o-WR_CHOICE_FULL_FIRST][0], merge_hits[o-WR_CHOICE_FULL_FIRST][1])};
      $display("RESULT wr_choice_sweep: merge fill of another line, %0d trials (P handshake to merge RD %0d cycles, W1 handshake to WR %0d), W2 presented 6 or 5 cycles before W1's WR, held and still carried by the WR (offset:partial/full):%s, %0d more W2 presented there and not held",
               merge_trials, merge_fill, merge_delay, merge_list, merge_early);
      $display("RESULT wr_choice_sweep: merge fill trials as W1's WR less P's merge RD, then W2's offset, h and its hold where W2 was held, z where Z went ahead of W2:%s",
               merge_aims);
    end
    if (unhit != 0)
      fail($sformatf("%0d offsets from %0d to %0d around the WR were not hit with both kinds of W2 (%0d and %0d with a full write queue)",
                     unhit, -WR_CHOICE_EARLY, WR_CHOICE_LATE, WR_CHOICE_FULL_FIRST,
                     WR_CHOICE_FULL_LAST));
  end
endtask
