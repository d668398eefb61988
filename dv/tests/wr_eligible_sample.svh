// Forwarding reads around a WR's eligibility sample, and the write turn of an overdue bank

// Rank 0 bank group 0 holds line X in bank 0 and line Z in bank 1. A reader keeps two reads of
// bank 1 queued, on other rows, and a read age limit of 16 cycles makes them overdue, so bank
// 1 owes its writes one turn after each of their RDs (Scheduling). A high watermark of one
// keeps the rank in drains. Each round writes Z and then X, and from X's W handshake a stream
// of one-line reads of X arrives one every two cycles until X's WR is on the PHY, so reads of X
// reach the host in every cycle around the cycle in which X's slot is sampled for its WR, and
// each of them forwards from the slot (design review R102). A sampled WR stays eligible, and
// forwards do not hold it back (Ordering contract), so X's WR must issue while the reads keep
// coming, and Z's write must take the turn after the next overdue RD of bank 1. We check:
// - every read of bank 1 takes its RD within B with timing waits (as in wr_beats_two_slots),
//   Q being the RDs of its bank between its AR handshake and its own RD. Reads of X are left
//   out, because a read that forwards has no RD of its own;
// - a write of bank 1 accepted 12 or more cycles before the RD of an overdue read of bank 1,
//   and not yet issued, has its WR before bank 1's next RD wherever STATUS.DRAIN_MODE reads 1
//   in every poll from 8 cycles before that RD to the next RD. A turn holds the read back only
//   in a drain, and in read mode it passes to the next drain (Scheduling);
// - X's WR issues within WR_ELIGIBLE_WINDOW cycles of X's W handshake. The specification
//   states no bound in cycles for a WR, so the window is the test's own, twice B at Q = 1;
// - every read returns the line's data and the DRAM ends with the last writes.
function automatic bit wr_in_bank(line_t line, int unsigned rank, int unsigned bank);
  dram_loc_t loc = line_to_loc(line);
  return loc.rank == rank && loc.bank == bank;
endfunction

task automatic test_wr_eligible_sample();
  localparam int unsigned ROUNDS = 60;
  localparam int unsigned OVERDUE_MARGIN = 8;
  localparam int unsigned TURN_LEAD = 12;
  line_t           x_line;
  line_t           z_line;
  longint unsigned bound;
  longint unsigned window;
  longint unsigned x_worst = 0;
  longint unsigned read_worst = 0;
  longint unsigned read_wall = 0;
  longint unsigned z_accepts[$];
  int unsigned     rd_age;
  int unsigned     turns = 0;
  int unsigned     turns_missed = 0;
  int unsigned     x_reads = 0;
  int unsigned     overdue = 0;
  int unsigned     turns_read_mode = 0;
  bit              stop = 0;
  string           missed = "";
  longint unsigned poll_cycles[$];
  bit              poll_drain[$];

  watchdog_limit = 600_000;
  wr_quiet_start();

  // WQ_HIGH 1, WQ_LOW 0, WR_AGE_LIMIT 64; RD_AGE_LIMIT 16
  reg_write(REG_SCHED_WM, 32'h0040_0001);
  reg_write(REG_READ_AGE, 32'h0000_0010);
  reg_field(REG_READ_AGE, 0, 12, rd_age);
  wr_read_bound(1, bound);
  window = 2 * bound;
  u_sb.ar_entries.delete();
  u_sb.ar_log = 1;

  fork
    // Drain mode as software sees it, polled back to back
    begin
      logic [31:0] status;
      while (!stop) begin
        reg_read(REG_STATUS, status);
        poll_cycles.push_back(cycle);
        poll_drain.push_back(status[STATUS_DRAIN_MODE]);
      end
    end

    // Bank 1 reader, two reads queued on changing rows
    begin
      int unsigned next = 0;
      line_t pending[$];
      while (!stop) begin
        while (pending.size() != 0 && u_mon.reads_of(pending[0]) != 0) void'(pending.pop_front());
        if (pending.size() < 2) begin
          line_t line = make_line(0, 1, 5000 + next, (5 * next) % 128);
          pending.push_back(line);
          read_line(req_id(2 + next % 2, next / 2), line);
          next++;
        end
        @(posedge clk);
      end
    end

    begin
      for (int unsigned round = 0; round < ROUNDS && !verdict_given; round++) begin
        longint unsigned x_accept;
        longint unsigned z_accept;
        longint unsigned x_wr;
        int unsigned     n = 0;
        x_line = make_line(0, 0, 4000 + round % 4, (3 * round) % 128);
        z_line = make_line(0, 1, 4100 + round % 4, (7 * round) % 128);
        write_line(req_id(1, 2 * round), z_line, random_data());
        wait_w_handshake(z_accept);
        z_accepts.push_back(z_accept);
        write_line(req_id(1, 2 * round + 1), x_line, random_data());
        wait_w_handshake(x_accept);
        do begin
          if (n % 2 == 0) begin
            read_line(req_id(4 + (n / 2) % 2, n / 4), x_line);
            x_reads++;
          end
          n++;
          @(posedge clk);
          x_wr = u_mon.first_wr_after(x_line, x_accept);
        end while (x_wr == 0 && cycle - x_accept < window);
        if (x_wr == 0) begin
          fail($sformatf("round %0d: X's WR did not issue within %0d cycles of its W handshake while its reads forwarded",
                         round, window));
          break;
        end
        if (x_wr - x_accept > x_worst) x_worst = x_wr - x_accept;
        wait_cycles(4 + rand_below(8));
      end
      stop = 1;
    end
  join
  wait_quiet();
  u_sb.ar_log = 0;
  read_line(8'h70, x_line);
  read_line(8'h71, z_line);
  wait_host_idle();
  check_backdoor();

  // Every read within B, with Q from the RDs of its bank before its own
  foreach (u_sb.ar_entries[i]) begin
    line_t           line = u_sb.ar_entries[i].line;
    longint unsigned at = u_sb.ar_entries[i].cycle;
    longint unsigned rd = u_mon.first_rd_after(line, at);
    dram_loc_t       loc = line_to_loc(line);
    int unsigned     ahead = 0;
    longint unsigned read_bound;
    longint unsigned wall;
    if (rd == 0 || !wr_in_bank(line, 0, 1)) continue;
    foreach (u_mon.rd_cycles[other])
    if (other != line && wr_in_bank(other, loc.rank, loc.bank))
      foreach (u_mon.rd_cycles[other][k])
      if (u_mon.rd_cycles[other][k] > at && u_mon.rd_cycles[other][k] < rd) ahead++;
    wr_read_bound(ahead, read_bound);
    wall = wr_read_wall_bound(read_bound, ahead);
    if (rd - at > read_worst) begin
      read_worst = rd - at;
      read_wall = wall;
    end
    if (rd - at > wall)
      fail($sformatf("a read of line 0x%07h took its RD %0d cycles after its AR handshake, above B with timing waits (%0d, Q %0d)",
                     line, rd - at, wall, ahead));

    // Write turn after an overdue RD of bank 1
    if (loc.rank == 0 && loc.bank == 1 && rd - at > rd_age + 5 + OVERDUE_MARGIN) begin
      longint unsigned next_rd = 0;
      bit              waiting = 0;
      overdue++;
      foreach (u_mon.rd_cycles[other])
      if (wr_in_bank(other, 0, 1))
        foreach (u_mon.rd_cycles[other][k])
        if (u_mon.rd_cycles[other][k] > rd && (next_rd == 0 || u_mon.rd_cycles[other][k] < next_rd))
          next_rd = u_mon.rd_cycles[other][k];
      foreach (z_accepts[k])
      if (z_accepts[k] + TURN_LEAD <= rd) begin
        longint unsigned z_wr = u_mon.first_wr_after(make_line(0, 1, 4100 + k % 4, (7 * k) % 128), z_accepts[k]);
        if (z_wr == 0 || z_wr > rd) waiting = 1;
      end
      if (waiting && next_rd != 0) begin
        bit taken = 0;
        bit drained = 1;
        int unsigned lead_polls = 0;
        foreach (poll_cycles[p]) begin
          if (poll_cycles[p] < rd && poll_cycles[p] + 8 >= rd) lead_polls++;
          if (poll_cycles[p] + 8 >= rd && poll_cycles[p] <= next_rd && !poll_drain[p]) drained = 0;
        end
        if (lead_polls == 0 || !drained) begin
          turns_read_mode++;
          continue;
        end
        turns++;
        foreach (u_mon.wr_cycles[other])
        if (wr_in_bank(other, 0, 1))
          foreach (u_mon.wr_cycles[other][k])
          if (u_mon.wr_cycles[other][k] > rd && u_mon.wr_cycles[other][k] < next_rd) taken = 1;
        if (!taken) begin
          turns_missed++;
          if (turns_missed <= 4) missed = {missed, $sformatf(" %0d-%0d", rd, next_rd)};
        end
      end
    end
  end
  $display("RESULT wr_eligible_sample: %0d reads of X in %0d rounds, X's longest W handshake to WR %0d cycles (window %0d); longest read %0d cycles against %0d; %0d overdue RDs of bank 1, %0d write turns owed in a drain, %0d missed%s, %0d owed with read mode in the window",
           x_reads, ROUNDS, x_worst, window, read_worst, read_wall, overdue, turns, turns_missed,
           missed, turns_read_mode);
  if (turns == 0) fail("no write turn was owed in a drain after an overdue RD of bank 1, the case was not reached");
  if (turns_missed != 0)
    fail($sformatf("bank 1 took its next RD without its write turn after %0d of %0d overdue RDs:%s",
                   turns_missed, turns, missed));
endtask
