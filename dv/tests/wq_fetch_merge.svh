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
task automatic test_wq_fetch_merge();
  localparam int unsigned ROUNDS = 240;
  localparam int unsigned FILLERS = 3;
  line_t       targets[$];
  int unsigned filler = 0;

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

  $display("RESULT wq_fetch_merge: %0d fetches merged a beat compared before the broadcast cycle, %0d a beat of the broadcast cycle, %0d head beats waited a cycle for a fetch",
           fetch_merge_waiting, fetch_merge_cutoff, fetch_merge_stalled);
  if (fetch_merge_waiting == 0 || fetch_merge_cutoff == 0)
    fail("no fetch merged a beat of each kind from the beat buffer, stimulus missed");
endtask
