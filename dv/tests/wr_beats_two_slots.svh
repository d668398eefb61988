// W beats in alternate cycles to the lines of two queued WRs while reads of the rank wait

// Bound B of Scheduling for a read with Q reads ahead of it in its bank's read queue, in
// counted cycles, from the registers in force
task automatic wr_read_bound(int unsigned ahead, output longint unsigned bound);
  int unsigned bl_age;
  int unsigned rd_age;
  int unsigned top;
  reg_field(REG_BL_AGE, 0, 12, bl_age);
  reg_field(REG_READ_AGE, 0, 12, rd_age);
  top = ((rd_age > 120) ? rd_age : 120) + 2;
  bound = ((bl_age > top) ? bl_age : top) + (BANKS_PER_RANK + 4) * (6 * ahead + 7);
endtask

// B counts no cycle in which the read's bank waits for a DRAM timing rule. At the ports we see
// wall cycles, so each of the 6Q + 7 commands of the bound is allowed the longest single wait
// of the set, write recovery and precharge after a WR, and the read's AR handshake is taken
// as its arrival less the five cycles to the bank candidate register (Read latency).
function automatic longint unsigned wr_read_wall_bound(longint unsigned bound, int unsigned ahead);
  int unsigned recovery = cycles_of(timing_active.cwl + 4 + timing_active.wr + timing_active.rp);
  return bound + 5 + longint'(recovery) * (6 * ahead + 7);
endfunction

// A writer sends full-line W beats to lines X and Y of rank 0 in alternate cycles, so each beat
// reaches the line of a queued WR while that WR can be in the tree. Reads of six banks of the
// same rank, X's and Y's banks among them, wait meanwhile, each bank with at most one read
// queued (Q = 0). A low high watermark keeps the rank going in and out of drains. Rank 1 and
// maintenance stay idle, so no uncounted cycle comes from them. Every read must take its RD
// within B (design review R101), and X and Y must end with their last writes.
task automatic test_wr_beats_two_slots();
  localparam int unsigned BEATS = 6000;
  line_t           x = make_line(0, 0, 410, 5);
  line_t           y = make_line(0, 1 * BANKS_PER_GROUP + 2, 420, 9);
  int unsigned     read_banks[$] = '{0, 1 * BANKS_PER_GROUP + 2, 1, 3 * BANKS_PER_GROUP, 5 * BANKS_PER_GROUP + 1, 7 * BANKS_PER_GROUP + 3};
  line_t           pending[int unsigned];
  line_t           read_lines[$];
  longint unsigned bound;
  longint unsigned wall;
  longint unsigned worst = 0;
  line_t           worst_line = '0;
  int unsigned     reads = 0;
  int unsigned     missing = 0;
  int unsigned     x_wrs;
  int unsigned     y_wrs;
  bit              stop = 0;

  watchdog_limit = 400_000;
  wr_quiet_start();

  // WQ_HIGH 2, WQ_LOW 0, WR_AGE_LIMIT 64
  reg_write(REG_SCHED_WM, 32'h0040_0002);
  wr_read_bound(0, bound);
  wall = wr_read_wall_bound(bound, 0);
  u_sb.ar_entries.delete();
  u_sb.ar_log = 1;

  fork
    begin
      for (int unsigned n = 0; n < BEATS; n++) begin
        while (u_axi.aw_backlog() > 4) @(posedge clk);
        write_line(req_id(1, n), (n % 2 == 0) ? x : y, random_data());
      end
      while (!u_axi.idle()) @(posedge clk);
      stop = 1;
    end
    begin
      int unsigned next = 0;
      while (!stop) begin
        foreach (read_banks[i]) begin
          int unsigned bank = read_banks[i];
          if (pending.exists(bank) && u_mon.reads_of(pending[bank]) == 0) continue;
          if (!rand_pct(40)) continue;
          pending[bank] = make_line(0, bank, 3000 + next, (3 * next) % 128);
          read_lines.push_back(pending[bank]);
          read_line(req_id(2 + next % 4, next / 4), pending[bank]);
          next++;
        end
        @(posedge clk);
      end
    end
  join
  wait_quiet();
  u_sb.ar_log = 0;
  x_wrs = u_mon.writes_of(x);
  y_wrs = u_mon.writes_of(y);
  read_line(8'h70, x);
  read_line(8'h71, y);
  wait_host_idle();
  check_backdoor();

  // Each read line is read once, so its first RD after its AR handshake is its own
  foreach (u_sb.ar_entries[i]) begin
    line_t line = u_sb.ar_entries[i].line;
    longint unsigned rd;
    if (line == x || line == y) continue;
    rd = u_mon.first_rd_after(line, u_sb.ar_entries[i].cycle);
    reads++;
    if (rd == 0) begin
      missing++;
      continue;
    end
    if (rd - u_sb.ar_entries[i].cycle > worst) begin
      worst = rd - u_sb.ar_entries[i].cycle;
      worst_line = line;
    end
  end
  $display("RESULT wr_beats_two_slots: %0d reads, longest AR handshake to RD %0d cycles (line 0x%07h) against B %0d counted cycles and %0d wall cycles; %0d and %0d WRs of X and Y for %0d beats",
           reads, worst, worst_line, bound, wall, x_wrs, y_wrs, BEATS);
  if (missing != 0) fail($sformatf("%0d reads have no RD of their line on the PHY", missing));
  if (worst > wall)
    fail($sformatf("a read of line 0x%07h took its RD %0d cycles after its AR handshake, above B with timing waits (%0d)",
                   worst_line, worst, wall));
  if (reads < 100) fail($sformatf("only %0d reads were sent, the case was not reached", reads));
  if (x_wrs < 2 || y_wrs < 2)
    fail($sformatf("X took %0d and Y %0d WRs, so the beats did not meet queued WRs of both lines",
                   x_wrs, y_wrs));
endtask
