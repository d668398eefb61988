// A polled line must not pin a scrub slot due to cancel or a doomed write due to drop

// Reads of one line from four requesters, each keeping POLL_DEPTH one-line reads outstanding
bit wr_poll_stop = 0;

task automatic wr_poll(line_t line, int unsigned first_req);
  localparam int unsigned POLL_DEPTH = 4;
  int unsigned next = 0;
  while (!wr_poll_stop) begin
    for (int unsigned r = first_req; r < first_req + 4; r++)
    if (model.outstanding_reads_of(r) + u_axi.ar_backlog() < POLL_DEPTH + 2) begin
      read_line(req_id(r, next), line);
      next++;
    end
    @(posedge clk);
  end
endtask

// Longest run of cycles in [from, upto) without a RD of the line on the PHY
function automatic longint unsigned wr_rd_gap(line_t line, longint unsigned from,
                                              longint unsigned upto);
  longint unsigned last = from;
  longint unsigned gap = 0;
  if (u_mon.rd_cycles.exists(line))
    foreach (u_mon.rd_cycles[line][i]) begin
      longint unsigned at = u_mon.rd_cycles[line][i];
      if (at < from || at >= upto) continue;
      if (at - last > gap) gap = at - last;
      last = at;
    end
  if (upto - last > gap) gap = upto - last;
  return gap;
endfunction

// A slot marked for cancel or drop takes no new forwards, and a read of its line goes to DRAM
// (Ordering contract, design review R125). While a line is polled, its reads therefore keep
// reaching the PHY, apart from the short time in which the slot waits for its merge read and
// the forwards already counted copy out. We allow RD_GAP cycles, ten times the unloaded read
// latency, for that. A slot pinned by the polls would stop the line's RDs until the polling
// ends.
//
// First the patrol scrub reaches a clean line L that is polled throughout, and its slot must be
// cancelled with no write-back. Then line M is made uncorrectable in the DRAM and polled, and a
// partial write to M must be dropped with BRESP SLVERR while the polling goes on, with the
// writes behind it answered too. Every poll returns the DRAM data of L, or SLVERR for M.
// A writer keeps writing other lines in both phases, and each of its W beats must be taken.
task automatic test_wr_poll_cancel();
  localparam longint unsigned RD_GAP = 360;
  localparam longint unsigned POLL_CYCLES = 4000;
  localparam int unsigned PATROL_STEP = 64;
  line_t           clean = line_t'(6);
  line_t           doomed = make_line(1, 11, 2900, 17);
  line_t           others[$];
  longint unsigned begin_cycle;
  longint unsigned patrol_cycle = 0;
  longint unsigned write_cycle;
  longint unsigned b_cycle = 0;
  longint unsigned gap;
  int unsigned     patrol;
  int unsigned     scrub_writes;
  int unsigned     b_before;
  int unsigned     slverr_before;
  int unsigned     w_before;

  watchdog_limit = 400_000;
  wr_quiet_start();
  for (int unsigned i = 0; i < 16; i++) write_line(8'h01, line_t'(i), random_data());
  for (int unsigned i = 0; i < 24; i++) others.push_back(make_line(i % 2, 20 + i % 8, 3100 + i, i));
  wait_host_idle();
  reg_write(REG_CNT_CLEAR, 32'h1);

  // Patrol over a polled clean line
  wr_poll_stop = 0;
  w_before = u_sb.w_count;
  fork
    wr_poll(clean, 0);
    begin
      for (int unsigned n = 0; !wr_poll_stop; n++) begin
        while (u_axi.aw_backlog() > 2) @(posedge clk);
        write_line(req_id(5, n), others[n % others.size()], random_data());
        wait_cycles(8);
      end
    end
    begin
      wait_cycles(300);
      begin_cycle = cycle;
      reg_write(REG_PATROL_INTERVAL, PATROL_STEP);
      set_ctrl_bit(CTRL_PATROL_ENABLE, 1);
      do begin
        reg_field(REG_PATROL_LINE, 0, 29, patrol);
      end while (patrol <= clean && cycle - begin_cycle < POLL_CYCLES);
      patrol_cycle = cycle;
      set_ctrl_bit(CTRL_PATROL_ENABLE, 0);
      wait_cycles(POLL_CYCLES);
      wr_poll_stop = 1;
    end
  join
  wait_host_idle();
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  gap = wr_rd_gap(clean, begin_cycle, patrol_cycle + POLL_CYCLES);
  $display("RESULT wr_poll_cancel: patrol passed line %0d in cycle %0d; longest run without a RD of it %0d cycles against %0d; %0d scrub write-backs; %0d W beats of the writer",
           clean, patrol_cycle, gap, RD_GAP, scrub_writes, u_sb.w_count - w_before);
  if (patrol <= clean)
    fail($sformatf("PATROL_LINE reads %0d, the patrol did not reach line %0d", patrol, clean));
  if (gap > RD_GAP)
    fail($sformatf("the polled clean line took no RD for %0d cycles while its scrub slot was due to cancel",
                   gap));
  if (scrub_writes != 0) fail($sformatf("%0d scrub write-backs of clean lines", scrub_writes));
  check_backdoor();

  // Doomed partial write under polling
  begin
    dram_loc_t loc = line_to_loc(doomed);
    write_line(8'h02, doomed, random_data());
    wait_host_idle();
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, device_mask(10'b0000010110));
    model.set_fault(doomed, FAULT_UNCORRECTABLE);
  end
  wr_poll_stop = 0;
  slverr_before = model.bresp_count[RESP_SLVERR];
  fork
    wr_poll(doomed, 0);
    begin
      wait_cycles(200);
      b_before = model.b_count;
      write_line(8'h03, doomed, random_data(), 64'h0000_00FF_FFFF_0000);
      wait_w_handshake(write_cycle);
      for (int unsigned n = 0; n < 8; n++) write_line(8'h03, others[n], random_data());
      while (model.b_count < b_before + 9 && cycle - write_cycle < POLL_CYCLES) @(posedge clk);
      if (model.b_count >= b_before + 1) b_cycle = cycle;
      wait_cycles(400);
      wr_poll_stop = 1;
    end
  join
  wait_quiet();
  gap = wr_rd_gap(doomed, write_cycle, write_cycle + 600);
  $display("RESULT wr_poll_cancel: doomed write accepted in cycle %0d, %0d of 9 B responses by cycle %0d (%0d SLVERR); longest run without a RD of the line %0d cycles against %0d",
           write_cycle, model.b_count - b_before, b_cycle, model.bresp_count[RESP_SLVERR] - slverr_before,
           gap, RD_GAP);
  if (b_cycle == 0 || model.b_count < b_before + 9)
    fail($sformatf("%0d of 9 B responses came in %0d cycles while the doomed line was polled",
                   model.b_count - b_before, POLL_CYCLES));
  if (model.bresp_count[RESP_SLVERR] - slverr_before != 1)
    fail($sformatf("%0d SLVERR B responses, one expected for the doomed write",
                   model.bresp_count[RESP_SLVERR] - slverr_before));
  if (gap > RD_GAP)
    fail($sformatf("the polled doomed line took no RD for %0d cycles while its slot was due to drop", gap));
  wait_host_idle();
  check_backdoor();
endtask
