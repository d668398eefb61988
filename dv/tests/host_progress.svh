// Writes into a buffer that is always being re-read, and a copy engine that holds R

// The specification bounds a W beat's forward hold, at most (N + 2) x P + 2 cycles with
// P = max(FWD_WAIT, RD_LATENCY + 8) + RD_LATENCY + 11. Only requester 0 reads, so at most
// ROB_CAP reads forward (N). Each beat's hold is checked against that bound, and the hand-over
// to B time is reported. A one-beat partial write gets BVALID within T_B = B + RD_LATENCY + 13
// cycles of its W handshake, plus maintenance (Scheduling), with Q the reads queued in its
// merge read's bank. We take Q from the RDs of the buffer's bank between the W handshake and
// the B response, less the merge read, which can only overstate it. Writes with a refresh,
// RFM or DRFM of the rank in that window or within tRFC before it are left out, because the
// test does not work out M. T_B also leaves out the cycles in which the merge request waits
// for the host's request port behind the buffer reads. Those are not visible at the ports, so
// the check counts them and is stricter than T_B by that much.
task automatic test_reread_buffer_writes();
  line_t buffer = make_line(0, 9, 12000, 0);
  dram_loc_t buffer_loc = line_to_loc(buffer);
  bit stop = 0;
  int unsigned bursts = 0;
  int unsigned fwd_wait;
  int unsigned rob_cap;
  int unsigned period;
  int unsigned hold_limit;
  longint unsigned worst = 0;
  longint unsigned worst_accept = 0;
  bit worst_partial = 0;
  logic [31:0] host_cfg;
  longint unsigned partial_w[$];
  longint unsigned partial_b[$];
  longint unsigned maintenance[$];
  longint unsigned t_b_worst = 0;
  longint unsigned t_b_bound = 0;
  int unsigned t_b_checked = 0;
  int unsigned t_b_skipped = 0;

  watchdog_limit = 200_000;
  start();
  reg_read(REG_HOST_CFG, host_cfg);
  fwd_wait = host_cfg[31:24];  // FWD_WAIT
  rob_cap = host_cfg[HOST_CFG_ROB_CAP+:7];
  period = ((fwd_wait > rd_latency + 8) ? fwd_wait : rd_latency + 8) + rd_latency + 11;
  hold_limit = (rob_cap + 2) * period + 2;
  for (int unsigned col = 0; col < 64; col++) write_line(8'h01, buffer + line_t'(col), random_data());
  wait_host_idle();
  u_sb.clear_w_holds();

  fork
    // Maintenance commands of the buffer's rank
    while (!stop) begin
      @(posedge clk);
      if (rst_n && phy_cmd0_valid && phy_cmd0_rank == 0 &&
          (phy_cmd0_cmd == CMD_REFAB || phy_cmd0_cmd == CMD_REFSB || phy_cmd0_cmd == CMD_RFM ||
           phy_cmd0_cmd == CMD_DRFM))
        maintenance.push_back(cycle);
    end

    // Requester 0 keeps two or more 4 KB reads of the buffer outstanding
    begin
      while (!stop) begin
        if (model.outstanding_reads_of(0) + u_axi.ar_backlog() < 3) begin
          u_axi.read(8'h08, line_addr(buffer), 8'd63);
          bursts++;
        end
        @(posedge clk);
      end
    end

    // Requester 1 writes single lines into it, one at a time
    begin
      wait_cycles(300);
      for (int unsigned n = 0; n < 40; n++) begin
        longint unsigned begin_cycle = cycle;
        int unsigned b_before = model.b_count;
        line_t line = buffer + line_t'(rand_below(64));
        write_line(8'h01, line, random_data(), (n % 4 == 3) ? random_strb() : STRB_FULL);
        while (model.b_count == b_before) begin
          @(posedge clk);
          if (cycle - begin_cycle > 4 * hold_limit) break;
        end
        if (cycle - begin_cycle > worst) begin
          worst = cycle - begin_cycle;
          worst_accept = u_sb.last_w_cycle - begin_cycle;
          worst_partial = (n % 4 == 3);
        end
        if (model.b_count == b_before) break;
        if (n % 4 == 3) begin
          partial_w.push_back(u_sb.last_w_cycle);
          partial_b.push_back(u_sb.last_b_cycle);
        end
        wait_cycles(rand_below(20));
      end
      stop = 1;
    end
  join

  $display("RESULT reread_buffer_writes: longest W beat hold %0d cycles against the forward-hold bound of %0d (N = ROB_CAP %0d, FWD_WAIT %0d, RD_LATENCY %0d), longest hand-over to B %0d cycles (%s write, W handshake after %0d), %0d reads of the buffer",
           u_sb.w_hold_max, hold_limit, rob_cap, fwd_wait, rd_latency, worst,
           worst_partial ? "partial" : "full", worst_accept, bursts);
  if (u_sb.w_hold_max > hold_limit)
    fail($sformatf("a W beat into the re-read buffer was held %0d cycles, bound %0d",
                   u_sb.w_hold_max, hold_limit));
  if (worst > 4 * hold_limit)
    fail($sformatf("a write into the re-read buffer had no B response after %0d cycles", worst));

  // T_B for each partial write
  foreach (partial_w[i]) begin
    longint unsigned w = partial_w[i];
    longint unsigned b = partial_b[i];
    longint unsigned from = (w > cycles_of(timing_active.rfc) + 20) ? w - cycles_of(timing_active.rfc) - 20 : 0;
    longint unsigned bound;
    int unsigned     rds = 0;
    bit              busy = 0;
    foreach (maintenance[k]) if (maintenance[k] >= from && maintenance[k] <= b) busy = 1;
    if (busy) begin
      t_b_skipped++;
      continue;
    end
    foreach (u_mon.rd_cycles[line])
    if (wr_in_bank(line, buffer_loc.rank, buffer_loc.bank))
      foreach (u_mon.rd_cycles[line][k]) if (u_mon.rd_cycles[line][k] > w && u_mon.rd_cycles[line][k] < b) rds++;
    wr_read_bound((rds > 0) ? rds - 1 : 0, bound);
    bound += rd_latency + 13;
    t_b_checked++;
    if (b - w > t_b_worst) begin
      t_b_worst = b - w;
      t_b_bound = bound;
    end
    if (b - w > bound)
      fail($sformatf("a partial write into the re-read buffer took BVALID %0d cycles after its W handshake, above T_B of %0d (Q at most %0d)",
                     b - w, bound, (rds > 0) ? rds - 1 : 0));
  end
  $display("RESULT reread_buffer_writes: %0d partial writes checked against T_B, %0d left out for maintenance, longest W handshake to BVALID %0d cycles against T_B %0d",
           t_b_checked, t_b_skipped, t_b_worst, t_b_bound);
  if (t_b_checked == 0) fail("no partial write was checked against T_B");
  wait_quiet();
  wait_host_idle();
  check_backdoor();
endtask

// A copy engine reads a region and writes it one page on, and takes no R beat until all of
// its W data has been accepted. WREADY must not depend on R.
task automatic test_copy_engine_r_stall();
  line_t source = make_line(1, 4, 12100, 0);
  int unsigned w_before;
  int unsigned w_total = 0;
  longint unsigned begin_cycle;

  watchdog_limit = 200_000;
  start();
  for (int unsigned col = 0; col < 128; col++) write_line(8'h01, source + line_t'(col), random_data());
  wait_host_idle();

  for (int unsigned round = 0; round < 3; round++) begin
    u_axi.r_ready_pct = 0;
    w_before = u_sb.w_count;
    w_total = 0;

    // Eight 16-line reads fill the reorder buffer share, so the later bursts stay untagged
    for (int unsigned b = 0; b < 8; b++)
    u_axi.read(8'h10, line_addr(source + line_t'(16 * b)), 8'd15);
    wait_cycles(20);

    // Writes land in lines of the untagged bursts, more lines than the write queue holds
    for (int unsigned b = 0; b < 3; b++) begin
      data_t data_list[$];
      strb_t strb_list[$];
      for (int unsigned n = 0; n < 16; n++) begin
        data_list.push_back(random_data());
        strb_list.push_back((n % 5 == 2 && round == 1) ? random_strb() : STRB_FULL);
      end
      u_axi.write(8'h21, line_addr(source + line_t'(80 + 16 * b)), 8'd15, BURST_INCR, data_list,
                  strb_list);
      w_total += 16;
    end
    begin_cycle = cycle;
    while (u_sb.w_count - w_before < w_total && cycle - begin_cycle < 5000) @(posedge clk);
    $display("copy_engine_r_stall: round %0d, %0d of %0d W beats accepted in %0d cycles with R held",
             round, u_sb.w_count - w_before, w_total, cycle - begin_cycle);
    if (u_sb.w_count - w_before < w_total)
      fail($sformatf(
           "only %0d of %0d W beats accepted in 5000 cycles while RREADY was held low",
           u_sb.w_count - w_before,
           w_total
           ));
    u_axi.r_ready_pct = 100;
    wait_quiet();
  end
  wait_host_idle();
  check_backdoor();
endtask
