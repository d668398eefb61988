// Two reads of one line forwarding from its write-queue slot while the RAM ports stay busy

localparam int unsigned COPY_FWD_WAIT = 1;
localparam int unsigned COPY_ROUNDS = 96;
localparam int unsigned COPY_REQ_FIRST = 6;
localparam int unsigned COPY_REQ_SECOND = 7;
localparam int unsigned COPY_TCCD = 4;

// Stimulus knobs, with plusargs of the same names
int unsigned copy_fwd_wait = COPY_FWD_WAIT;
int unsigned copy_depth = 3;
int unsigned copy_tccd = COPY_TCCD;
bit copy_writes = 0;
bit copy_refresh = 0;

bit copy_stop;
bit copy_read_pause;
bit copy_write_pause;
bit copy_poll;
bit copy_measure;
longint unsigned copy_r_cycle[2];
longint unsigned copy_bubbles[$];
longint unsigned copy_poll_period;
longint unsigned copy_wr_cycles[$];
longint unsigned copy_rd_valids[$];

// R beats of the two target requesters, WR fetches and read returns at the PHY
always @(posedge clk) begin
  if (s_axi_rvalid && s_axi_rready) begin
    if (s_axi_rid[2:0] == 3'(COPY_REQ_FIRST)) copy_r_cycle[0] = cycle;
    if (s_axi_rid[2:0] == 3'(COPY_REQ_SECOND)) copy_r_cycle[1] = cycle;
  end
  if (copy_measure) begin
    if (phy_cmd1_valid && phy_cmd1_cmd == CMD_WR) copy_wr_cycles.push_back(cycle);
    if (phy_rd_valid) copy_rd_valids.push_back(cycle);
  end
end

// Row-hit read bursts of 16 lines on both ranks from requesters 0 to 5
task automatic copy_read_streams();
  int unsigned column[HOLD_STREAMS];
  int unsigned row[HOLD_STREAMS];
  for (int unsigned s = 0; s < HOLD_STREAMS; s++) begin
    column[s] = 0;
    row[s] = 21000 + 64 * s;
  end
  while (!copy_stop) begin
    for (int unsigned s = 0; s < HOLD_STREAMS; s++) begin
      if (!copy_read_pause && model.outstanding_reads_of(s) < copy_depth &&
          u_axi.ar_backlog() < 3) begin
        u_axi.read(8'(s) | 8'(rand_below(4) << 3),
                   line_addr(make_line(s % 2, 4 * (s / 2), row[s], column[s])), 8'd15);
        column[s] += 16;
        if (column[s] == 128) begin
          column[s] = 0;
          row[s]++;
        end
      end
    end
    @(posedge clk);
  end
endtask

// Full lines to banks of their own, for WR fetches on the write-queue read port. They are off
// by default, because every WR takes a column slot from the reads and so leaves the
// reorder-buffer port free one read latency later.
task automatic copy_write_stream();
  int unsigned n = 0;
  while (copy_writes && !copy_stop) begin
    if (!copy_write_pause && u_axi.aw_backlog() < 2 && u_axi.w_queue.size() < 2) begin
      write_line(8'h0D, make_line(n % 2, 16 + (n / 2) % 12, 31000 + n / 256, n % 128),
                 random_data());
      n++;
    end
    wait_cycles(6);
  end
endtask

// CNT_BUBBLE read back to back, one entry per bubble at the cycle its count was seen
task automatic copy_poll_bubbles();
  logic [31:0] count;
  logic [15:0] last;
  longint unsigned previous;
  reg_read(REG_CNT_BUBBLE, count);
  last = count[15:0];
  previous = cycle;
  while (copy_poll) begin
    reg_read(REG_CNT_BUBBLE, count);
    if (cycle - previous > copy_poll_period) copy_poll_period = cycle - previous;
    previous = cycle;
    repeat (int'(16'(count[15:0] - last))) copy_bubbles.push_back(cycle);
    last = count[15:0];
  end
endtask

// Cycles without a read return from the AR of the first read, for the log
function automatic string copy_gaps(longint unsigned from, longint unsigned upto,
                                    ref longint unsigned returns[$], input int unsigned limit);
  bit          busy[longint unsigned];
  string       text = "";
  int unsigned shown = 0;
  int unsigned total = 0;
  foreach (returns[i]) busy[returns[i]] = 1;
  for (longint unsigned c = from; c <= upto; c++) begin
    if (busy.exists(c)) continue;
    total++;
    if (shown < limit) begin
      text = {text, $sformatf(" %0d", c - from)};
      shown++;
    end
  end
  return $sformatf("%0d at%s%s", total, text, (total > shown) ? " ..." : "");
endfunction

// Offsets from the AR of the first read, for the log
function automatic string copy_offsets(longint unsigned from, longint unsigned upto,
                                       ref longint unsigned cycles[$], input int unsigned limit);
  string text = "";
  int unsigned shown = 0;
  int unsigned total = 0;
  foreach (cycles[i]) begin
    if (cycles[i] < from || cycles[i] > upto) continue;
    total++;
    if (shown < limit) begin
      text = {text, $sformatf(" %0d", cycles[i] - from)};
      shown++;
    end
  end
  return $sformatf("%0d at%s%s", total, text, (total > shown) ? " ..." : "");
endfunction

task automatic test_forward_two_copies(bit behind_held);
  timing_t dense = TIMING_DEFAULT;
  logic [31:0] host_cfg;
  string name = behind_held ? "forward_copy_behind_held" : "forward_two_copies";
  int unsigned forwarded = 0;
  int unsigned two_bubbles = 0;
  int unsigned reached = 0;
  longint unsigned slack;

  void'($value$plusargs("COPY_FWD_WAIT=%d", copy_fwd_wait));
  if (copy_fwd_wait == 0 || copy_fwd_wait > 255) copy_fwd_wait = COPY_FWD_WAIT;
  void'($value$plusargs("COPY_DEPTH=%d", copy_depth));
  if (copy_depth == 0 || copy_depth > 16) copy_depth = 3;
  void'($value$plusargs("COPY_WRITES=%d", copy_writes));
  void'($value$plusargs("COPY_REFRESH=%d", copy_refresh));
  void'($value$plusargs("COPY_TCCD=%d", copy_tccd));
  if (copy_tccd < 4 || copy_tccd > 255) copy_tccd = COPY_TCCD;

  // Refresh is off by default, because a REFab leaves one rank to fill every second column
  // slot, and a gap in the read returns lets the second copy go without its bubble
  watchdog_limit = 400_000;
  start();
  wait_recovered();
  if (!copy_refresh) set_refresh(0, 0, ref_postpone);
  dense.rank_turn = 8'd0;

  // At the default tCCD_S of 8 nCK a rank takes a RD only every other cycle, so one lost slot
  // of the other rank leaves a gap in the read returns, and a waiting copy takes it without
  // its bubble. At 4 nCK, one burst, either rank can fill every column slot.
  dense.ccd_s = 8'(copy_tccd);
  dense.ccd_l = 8'(copy_tccd);
  commit_timing(dense);

  // The shortest wait, so a copy asks for its bubble after one blocked cycle as in the model
  reg_read(REG_HOST_CFG, host_cfg);
  host_cfg[HOST_CFG_FWD_WAIT+:8] = 8'(copy_fwd_wait);
  reg_write(REG_HOST_CFG, host_cfg);
  reg_expect(REG_HOST_CFG, host_cfg, 32'hFF00_0000, "HOST_CFG.FWD_WAIT");

  copy_stop = 0;
  copy_read_pause = 0;
  copy_write_pause = 0;
  copy_poll = 1;
  copy_poll_period = 0;
  copy_bubbles.delete();
  copy_wr_cycles.delete();
  copy_rd_valids.delete();
  copy_measure = 1;
  fork
    copy_read_streams();
    copy_write_stream();
    copy_poll_bubbles();
  join_none
  wait_cycles(400);

  for (int unsigned i = 0; i < COPY_ROUNDS; i++) begin
    line_t line = make_line(i % 2, 20 + i % 8, 43000 + i, (7 * i) % 128);
    int unsigned reads_before = u_mon.reads_of(line);
    int unsigned w_seen;
    int unsigned ar_seen;
    int unsigned from;
    longint unsigned ar_cycle;
    longint unsigned first_r;
    longint unsigned last_r;
    longint unsigned bubble[$];
    bit is_forwarded;
    bit is_reached = 0;
    string verdict;

    // Full write to L, alone on the W channel
    copy_write_pause = 1;
    while (u_axi.w_queue.size() != 0 || u_axi.wvalid) @(posedge clk);
    w_seen = u_sb.w_count;
    write_line(8'h0C, line, random_data());
    while (u_sb.w_count == w_seen) @(posedge clk);
    copy_write_pause = 0;
    wait_cycles(2 + i % 5);

    // Two one-line reads of L from requesters of their own, back to back on AR
    copy_r_cycle[0] = 0;
    copy_r_cycle[1] = 0;
    from = copy_bubbles.size();
    copy_read_pause = 1;
    while (u_axi.ar_backlog() != 0) @(posedge clk);
    ar_seen = u_sb.ar_count;
    read_line(8'(COPY_REQ_FIRST) | 8'((i % 32) << 3), line);
    read_line(8'(COPY_REQ_SECOND) | 8'((i % 32) << 3), line);
    while (u_sb.ar_count < ar_seen + 1) @(posedge clk);
    ar_cycle = u_sb.last_ar_cycle;
    while (u_sb.ar_count < ar_seen + 2) @(posedge clk);
    copy_read_pause = 0;

    // The held variant stops new bursts at a swept offset, so that the returns of the bursts
    // in flight end somewhere around the first copy's bubble
    if (behind_held) begin
      wait_cycles(i % 48);
      copy_read_pause = 1;
    end
    while ((copy_r_cycle[0] == 0 || copy_r_cycle[1] == 0) && cycle - ar_cycle < 20_000)
      @(posedge clk);
    if (copy_r_cycle[0] == 0 || copy_r_cycle[1] == 0) begin
      fail($sformatf("%s: round %0d, a read of L has no R beat after 20,000 cycles", name, i));
      break;
    end
    first_r = (copy_r_cycle[0] < copy_r_cycle[1]) ? copy_r_cycle[0] : copy_r_cycle[1];
    last_r = (copy_r_cycle[0] < copy_r_cycle[1]) ? copy_r_cycle[1] : copy_r_cycle[0];
    wait_cycles(int'(copy_poll_period) + 4);
    copy_read_pause = 0;

    // Bubbles seen from the AR until just after the last R beat
    for (int unsigned n = from; n < copy_bubbles.size(); n++)
      if (copy_bubbles[n] <= last_r + copy_poll_period + 2) bubble.push_back(copy_bubbles[n]);
    is_forwarded = u_mon.reads_of(line) == reads_before;

    // A bubble's empty entry leaves the decoder at least RD_LATENCY + 2 cycles after its
    // broadcast, and the copy it serves reaches the R channel after that. The poll sees the
    // count up to a poll period and a few cycles late.
    slack = copy_poll_period + 3;
    if (is_forwarded) begin
      forwarded++;
      if (!behind_held && bubble.size() == 2) begin
        two_bubbles++;
        is_reached = first_r + slack >= bubble[0] + rd_latency + 3 &&
            last_r + slack >= bubble[1] + rd_latency + 3 && last_r >= first_r + rd_latency;
      end
      if (behind_held && bubble.size() >= 1)
        is_reached = first_r + slack >= bubble[0] + rd_latency + 3 && last_r <= first_r + 4;
    end
    if (is_reached) reached++;

    verdict = !is_forwarded ? "went to DRAM" : is_reached ? "reached" : "forwarded";
    $display(
        "%s: round %0d, AR at %0d, R beats at +%0d and +%0d, bubbles %s, WR fetches %s, read returns %s, cycles without a return %s, %s",
        name, i, ar_cycle, copy_r_cycle[0] - ar_cycle, copy_r_cycle[1] - ar_cycle,
        copy_offsets(ar_cycle, last_r + copy_poll_period + 2, bubble, 4), copy_offsets(ar_cycle, last_r, copy_wr_cycles, 6),
        copy_offsets(ar_cycle, last_r, copy_rd_valids, 0), copy_gaps(ar_cycle, last_r, copy_rd_valids, 8),
        verdict);
    copy_wr_cycles.delete();
    copy_rd_valids.delete();
    wait_cycles(40 + i % 7);
  end

  copy_stop = 1;
  copy_poll = 0;
  copy_measure = 0;
  wait_cycles(20);
  wait_quiet(100_000);
  wait_host_idle();

  // One bubble is outstanding from its request until its empty entry has left the decoder
  for (int unsigned n = 1; n < copy_bubbles.size(); n++)
    if (copy_bubbles[n] + copy_poll_period < copy_bubbles[n-1] + rd_latency + 3)
      fail($sformatf("%s: bubbles seen at %0d and %0d, closer than the read latency allows",
                     name, copy_bubbles[n-1], copy_bubbles[n]));

  $display(
      "RESULT %s: %0d of %0d rounds reached the timing, %0d forwarded both reads, %0d with two bubbles, %0d bubbles in all, CNT_BUBBLE polled every %0d cycles at most, FWD_WAIT %0d, tCCD %0d nCK",
      name, reached, COPY_ROUNDS, forwarded, two_bubbles, copy_bubbles.size(), copy_poll_period,
      copy_fwd_wait, copy_tccd);
  if (reached == 0) fail($sformatf("%s: no round reached the scenario's timing", name));
  check_backdoor();
endtask
