// WR data fetch of a slot whose beats still wait in the beat buffer

int unsigned fetch_merge_waiting;
int unsigned fetch_merge_cutoff;
int unsigned fetch_merge_stalled;

// Beats the fetch takes from the buffer, told apart by where they are in the broadcast cycle:
// compared earlier and still waiting for the RAM port, or compared in that cycle
always @(posedge clk) begin
  if (rst_n && u_dut.u_host.u_wq.wr_issue) begin
    int unsigned taken;
    bit at_cutoff;
    taken = $countones(u_dut.u_host.u_wq.take_next);
    at_cutoff = u_dut.u_host.u_wq.w_fire &&
        (|(u_dut.u_host.u_wq.w_slot_mask & u_dut.u_host.u_wq.issue_now));
    if (at_cutoff) fetch_merge_cutoff++;
    if (taken > int'(at_cutoff)) fetch_merge_waiting++;
  end
  if (rst_n && u_dut.u_host.u_wq.fetch_stall) fetch_merge_stalled++;
end

// A full write to a fresh line is followed, after a random gap, by a second write to it,
// while partial writes to fresh lines of the same rank keep merge fills on the write-queue
// RAM port. The second beats fall before, in and after the first WR's broadcast cycle. Every
// line must end with the second write over the first, and every read returns one of its
// states.
//
// A random gap rarely puts the second beat next to the WR, so a second phase aims it. A
// partial write P to an idle bank of rank 1 goes first, and the full write W1 to an idle bank
// of rank 0 follows so that W1's WR lands a swept number of cycles after P's merge RD, where
// P's merge fill takes the RAM write port. The second write W2 is aimed at a swept offset
// from W1's WR. Both delays are measured on the first two trials, as in wr_choice_sweep.
localparam int FETCH_AIM_SHIFT_FIRST = 14;
localparam int FETCH_AIM_SHIFT_LAST = 24;
localparam int FETCH_AIM_OFFSET_FIRST = -4;
localparam int FETCH_AIM_OFFSET_LAST = 1;

task automatic test_wq_fetch_merge();
  localparam int unsigned ROUNDS = 240;
  localparam int unsigned FILLERS = 3;
  line_t       targets[$];
  int unsigned filler = 0;
  int          aim_shift_first = FETCH_AIM_SHIFT_FIRST;
  int          aim_shift_last = FETCH_AIM_SHIFT_LAST;
  int          merge_fill = 0;
  int          merge_delay = 0;
  int unsigned lead = 2;
  int unsigned aimed = 0;
  string       aims = "";

  watchdog_limit = 400_000;
  fetch_merge_waiting = 0;
  fetch_merge_cutoff = 0;
  fetch_merge_stalled = 0;
  start();
  wait_recovered();
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;

  for (int unsigned round = 0; round < ROUNDS; round++) begin
    line_t line = make_line(0, round % 32, 700 + round / 32, 2 * (round % 64));
    targets.push_back(line);
    throttle(2);
    for (int unsigned i = 0; i < FILLERS; i++) begin
      write_line(req_id(3, i), make_line(0, rand_below(32), 900 + filler / 128, filler % 128),
                 random_data(), random_strb());
      filler++;
    end
    write_line(req_id(1, round), line, random_data());
    wait_cycles(rand_below(24));
    write_line(req_id(2, round), line, random_data(), rand_pct(50) ? STRB_FULL : random_strb());
    if (rand_pct(30)) read_line(req_id(4, round), line);
    wait_cycles(rand_below(8));
  end

  wait_quiet();
  u_sb.w_hold_log = 0;

  // Second beat of each target against the first WR after its first beat, at the ports
  begin
    int unsigned offsets[int];
    string text = "";
    foreach (targets[i]) begin
      longint unsigned accepts[$];
      longint unsigned wr;
      foreach (u_sb.w_holds[k]) if (u_sb.w_holds[k].line == targets[i]) accepts.push_back(u_sb.w_holds[k].accept);
      if (accepts.size() < 2) continue;
      wr = u_mon.first_wr_after(targets[i], accepts[0]);
      if (wr == 0) continue;
      begin
        int offset = int'(longint'(accepts[1]) - longint'(wr));
        if (offset < -4) offset = -99;
        if (offset > 4) offset = 99;
        offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
      end
    end
    foreach (offsets[o]) text = {text, $sformatf(" %0d:%0d", o, offsets[o])};
    $display("wq_fetch_merge: second W handshake less the first WR, offset:rounds (-99 and 99 for beyond 4):%s", text);
  end
  foreach (targets[i]) read_line(8'h30, targets[i]);
  wait_host_idle();
  check_backdoor();

  // Aimed phase: shift is W1's WR less P's merge RD, offset is W2's first cycle less W1's WR
  void'($value$plusargs("FETCH_AIM_SHIFT_FIRST=%d", aim_shift_first));
  void'($value$plusargs("FETCH_AIM_SHIFT_LAST=%d", aim_shift_last));
  u_sb.w_hold_log = 1;
  for (int n = -2; n < (aim_shift_last - aim_shift_first + 1) *
                      (FETCH_AIM_OFFSET_LAST - FETCH_AIM_OFFSET_FIRST + 1) * 2 &&
       !verdict_given; n++) begin
    int              pair = (n < 0) ? 0 : n / 2;
    bit              full = (n < 0) ? 1'b1 : 1'(n % 2);
    int              shift = aim_shift_first + pair / (FETCH_AIM_OFFSET_LAST - FETCH_AIM_OFFSET_FIRST + 1);
    int              offset_aim = FETCH_AIM_OFFSET_FIRST + pair % (FETCH_AIM_OFFSET_LAST - FETCH_AIM_OFFSET_FIRST + 1);
    int unsigned     index = unsigned'(n + 2);
    line_t           partial_line = make_line(1, 24 + index % 8, 5000 + index, (3 * index) % 128);
    line_t           line = make_line(0, 8 + index % 8, 5400 + index, (5 * index) % 128);
    int unsigned     waiting_before = fetch_merge_waiting;
    int unsigned     cutoff_before = fetch_merge_cutoff;
    int unsigned     from;
    int              wait_for;
    longint unsigned handed;
    longint unsigned partial_accept;
    longint unsigned accept;
    longint unsigned present;
    longint unsigned second_accept;
    longint unsigned wr;
    longint unsigned merge_rd;

    write_line(8'h05, partial_line, random_data(), random_strb());
    wait_w_handshake(partial_accept);
    wait_for = (n < 0) ? 60 : merge_fill + shift - merge_delay - int'(lead);
    if (wait_for > 0) wait_cycles(wait_for);
    handed = cycle;
    write_line(8'h01, line, random_data());
    wait_w_handshake(accept);
    if (n < 0) begin
      wait_host_idle();
      wr = u_mon.first_wr_after(line, accept);
      merge_rd = u_mon.first_rd_after(partial_line, partial_accept);
      if (wr == 0 || merge_rd == 0) begin
        fail($sformatf("no WR of line 0x%07h or no merge RD of line 0x%07h", line, partial_line));
        break;
      end
      merge_delay = int'(wr - accept);
      merge_fill = int'(merge_rd - partial_accept);
      lead = unsigned'(int'(accept - handed));
      continue;
    end

    wait_for = merge_delay + offset_aim - int'(lead);
    if (wait_for > 0) wait_cycles(wait_for);
    from = u_sb.w_holds.size();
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
    if (wr == 0 || merge_rd == 0) continue;
    aimed++;
    aims = {aims, $sformatf(" %0d:%0d%s%s%s", int'(wr) - int'(merge_rd), int'(present) - int'(wr),
                            (second_accept > present) ? $sformatf("h%0d", second_accept - present) : "",
                            (fetch_merge_waiting != waiting_before) ? "w" : "",
                            (fetch_merge_cutoff != cutoff_before) ? "c" : "")};
  end
  u_sb.w_hold_log = 0;
  wait_host_idle();
  check_backdoor();
  $display("wq_fetch_merge: aimed trials as W1's WR less P's merge RD, then W2's offset from the WR, h and its hold where W2 was held, w and c where the fetch merged a waiting beat or a beat of the broadcast cycle (P handshake to merge RD %0d cycles, W1 handshake to WR %0d):%s",
           merge_fill, merge_delay, aims);

  $display("RESULT wq_fetch_merge: %0d fetches merged a beat compared before the broadcast cycle, %0d a beat of the broadcast cycle, %0d head beats waited a cycle for a fetch, %0d aimed trials",
           fetch_merge_waiting, fetch_merge_cutoff, fetch_merge_stalled, aimed);
  if (fetch_merge_waiting == 0 || fetch_merge_cutoff == 0)
    fail("no fetch merged a beat of each kind from the beat buffer, stimulus missed");
endtask
