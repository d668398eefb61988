// rst_n one to four cycles after a WR issues: the DRAM keeps the WR's own data

// Each round writes a full line K and then line L, with a partial write to L handed over right
// after L's first beat, so that it coalesces long before L's WR. K goes to another bank of the
// same rank and takes its WR just ahead of L, so the write-data path has just carried another
// line's codeword. rst_n is sampled low from the given number of edges after L's WR is on the
// PHY, for the minimum reset length of Reset and recovery (WRDATA_DELAY + 1 cycles) or three
// cycles more. The DRAM and the PHY model keep their state. After recovery and the enable, K
// and L are read back and must hold exactly their written data with OKAY, and the DRAM must
// hold it too: every WR issued before the reset gets its data, WRDATA_DELAY cycles after it.
task automatic wr_reset_round(int unsigned round, int unsigned after, int unsigned length);
  line_t           line = make_line(round % 2, (3 * round + 4) % BANKS_PER_RANK, 1500 + round,
                                    (13 * round) % 128);
  line_t           other = make_line(round % 2, (3 * round + 17) % BANKS_PER_RANK, 1600 + round,
                                     (5 * round) % 128);
  dram_loc_t       loc = line_to_loc(line);
  data_t           first = random_data();
  data_t           second = random_data();
  strb_t           strb = random_strb();
  data_t           other_data = random_data();
  data_t           expected;
  data_t           stored;
  longint unsigned other_accept;
  longint unsigned first_accept;
  longint unsigned second_accept = 0;
  longint unsigned wr;
  longint unsigned other_wr;
  longint unsigned low_edge;
  longint unsigned high_edge;
  int unsigned     w_seen;
  int unsigned     commands_before;
  int unsigned     beats_before;

  // Old contents, so that a lost WR leaves something to tell apart. K's bank takes its WR
  // first, so that it has waited longer than L's and wins their tie (Scheduling), and K's new
  // write, handed over first, then takes its ACT and WR ahead of L's.
  write_line(8'h41, other, random_data());
  wait_host_idle();
  write_line(8'h41, line, random_data());
  wait_host_idle();
  wait_cycles(cycles_of(timing_active.cwl + 4 + timing_active.wr + timing_active.rp));
  commands_before = wr_commands;
  beats_before = wr_data_beats;

  reset_on_wr_loc = loc;
  reset_on_wr_after = after;
  reset_on_wr_cycles = length;
  reset_on_wr_armed = 1;
  write_line(8'h42, other, other_data);
  write_line(8'h43, line, first);
  wait_w_handshake(other_accept);
  wait_w_handshake(first_accept);
  w_seen = u_sb.w_count;
  write_line(8'h44, line, second, strb);
  while (rst_n && u_sb.w_count == w_seen) @(posedge clk);
  if (u_sb.w_count != w_seen) second_accept = u_sb.last_w_cycle;
  while (rst_n) @(posedge clk);
  low_edge = cycle;
  @(posedge clk);
  #1;
  u_axi.flush();
  model.reset();
  while (!rst_n) @(posedge clk);
  high_edge = cycle;
  wait_cycles(WRDATA_DELAY + 2);

  wr = reset_on_wr_cycle;
  other_wr = u_mon.first_wr_after(other, other_accept);
  $display("wr_reset_data: round %0d, L's WR in cycle %0d, rst_n low from %0d for %0d cycles, K's WR in cycle %0d, second W beat in cycle %0d",
           round, wr, low_edge, high_edge - low_edge, other_wr, second_accept);
  if (low_edge - wr != after)
    fail($sformatf("round %0d: rst_n went low %0d cycles after the WR, %0d asked for", round,
                   low_edge - wr, after));
  if (high_edge - low_edge < WRDATA_DELAY + 1)
    fail($sformatf("round %0d: rst_n low for %0d cycles, below the minimum of %0d", round,
                   high_edge - low_edge, WRDATA_DELAY + 1));
  if (second_accept == 0 || second_accept + 3 > wr)
    fail($sformatf("round %0d: the partial write to L was not accepted well before L's WR (%0d, WR %0d)",
                   round, second_accept, wr));
  if (other_wr == 0 || other_wr > wr)
    fail($sformatf("round %0d: K's WR (cycle %0d) did not come before L's (cycle %0d), so the stimulus missed its case",
                   round, other_wr, wr));
  if (wr_data_beats - beats_before != wr_commands - commands_before)
    fail($sformatf("round %0d: %0d WRs and %0d write-data beats around the reset", round,
                   wr_commands - commands_before, wr_data_beats - beats_before));

  // The DRAM holds exactly what was written up to L's cutoff, and K's own write
  expected = model.merge_bytes(first, second, strb);
  stored = raw_to_data(u_dram.peek(loc.rank, loc.bank, loc.row, loc.col));
  if (stored != expected)
    fail($sformatf("round %0d: line L holds other data after the reset (bytes 0x%016h differ)",
                   round, model.byte_diff(stored, expected)));
  begin
    dram_loc_t other_loc = line_to_loc(other);
    stored = raw_to_data(u_dram.peek(other_loc.rank, other_loc.bank, other_loc.row, other_loc.col));
    if (stored != other_data)
      fail($sformatf("round %0d: line K holds other data after the reset (bytes 0x%016h differ)",
                     round, model.byte_diff(stored, other_data)));
  end

  // Through the controller, with OKAY
  wait_recovered();
  restore_after_reset();
  model.preload(line, expected);
  model.preload(other, other_data);
  read_line(8'h45, line);
  read_line(8'h46, other);
  wait_quiet();
  reset_on_wr_after = 1;
  reset_on_wr_cycles = WRDATA_DELAY + 2;
endtask

task automatic test_wr_reset_data();
  int unsigned round = 0;
  watchdog_limit = 400_000;
  start();
  wait_recovered();
  for (int unsigned length = WRDATA_DELAY + 1; length <= WRDATA_DELAY + 4; length += 3)
  for (int unsigned after = 1; after <= 4 && !verdict_given; after++) begin
    wr_reset_round(round, after, length);
    round++;
  end
  if (model.slverr_beats != 0) fail($sformatf("%0d read beats came back SLVERR", model.slverr_beats));
  $display("RESULT wr_reset_data: %0d resets from 1 to 4 cycles after a WR, %0d WR commands and %0d write-data beats",
           round, wr_commands, wr_data_beats);
  if (wr_data_beats != wr_commands)
    fail($sformatf("%0d WR commands and %0d write-data beats", wr_commands, wr_data_beats));
endtask
