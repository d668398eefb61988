// Controller resets with the DRAM initialized: recovery, post-reset returns and in-flight writes

// Count the open banks from the command log
function automatic int unsigned open_banks(ref bit is_open[RANKS][BANKS_PER_RANK]);
  int unsigned count = 0;
  foreach (is_open[r, b]) if (is_open[r][b]) count++;
  return count;
endfunction

// Reset with rows open, a REFab in progress and RDs in flight, then recovery is checked
task automatic reset_mid_refresh(int unsigned round);
  bit              is_open      [RANKS][BANKS_PER_RANK];
  int unsigned     seen = 0;
  longint unsigned refab_cycle = 0;
  longint unsigned last_rd_cycle = 0;
  int unsigned     refab_rank = 0;
  logic     [31:0] value;
  record_t         records      [$];
  bit              stop = 0;
  traffic_t        traffic = default_traffic();

  traffic.operations = 100_000;
  traffic.write_pct = 30;
  traffic.hot_pct = 80;
  traffic.backlog = 12;
  foreach (is_open[r, b]) is_open[r][b] = 0;
  cmd_log.delete();
  log_enable = 1;

  // Traffic until a REFab has just issued while rows are open and a RD was issued a cycle ago
  fork
    begin
      for (int unsigned i = 0; i < traffic.operations && !stop; i++) begin
        throttle(traffic.backlog);
        if (!stop) random_request(traffic);
      end
    end
    begin
      longint unsigned begin_cycle = cycle;
      while (!stop) begin
        @(posedge clk);
        #1;
        while (seen < cmd_log.size()) begin
          cmd_entry_t entry = cmd_log[seen++];
          case (entry.cmd)
            CMD_ACT: is_open[entry.rank][entry.bank] = 1;
            CMD_PRE: is_open[entry.rank][entry.bank] = 0;
            CMD_RD, CMD_WR: begin
              if (entry.ap) is_open[entry.rank][entry.bank] = 0;
              if (entry.cmd == CMD_RD) last_rd_cycle = entry.cycle;
            end
            CMD_REFAB: begin
              refab_cycle = entry.cycle;
              refab_rank  = entry.rank;
            end
            default: ;
          endcase
        end
        if (refab_cycle != 0 && cycle - refab_cycle < 100 && open_banks(is_open) != 0 &&
            cycle - last_rd_cycle <= 1)
          stop = 1;
        if (cycle - begin_cycle > 20_000) begin
          fail("no cycle with a REFab in progress, rows open and a RD in flight");
          stop = 1;
        end
      end
    end
  join
  log_enable = 0;
  $display("[%0d] reset %0d: REFab of rank %0d in cycle %0d, %0d banks open, last RD in %0d",
           cycle, round, refab_rank, refab_cycle, open_banks(is_open), last_rd_cycle);

  // Reads issued just before the reset return after it, because the trained latency is longer
  // than the reset
  reset_dut(WRDATA_DELAY + 2);

  // Requests wait in the queues until software has restored the registers
  for (int unsigned i = 0; i < 16; i++) begin
    line_t line = line_t'(rand32());
    write_line(8'h31, line, random_data());
    read_line(8'h32, line);
  end
  wait_recovered();
  wait_cycles(200);

  // Every bank took its recovery PRE, and the returns of RDs issued before reset were dropped
  // quietly
  foreach (bank_precharged[r, b])
  if (!bank_precharged[r][b])
    fail($sformatf("STATUS.RECOVERY cleared with no PRE to rank %0d bank %0d", r, b));
  if (post_reset_returns == 0) fail("no read data arrived after the reset, stimulus missed");
  reg_expect(REG_CNT_POST_RESET, post_reset_returns, 32'hFFFF_FFFF, "CNT_POST_RESET");
  reg_expect(REG_CNT_PHY_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_PHY_ERR after post-reset returns");
  reg_expect(REG_INT_STATUS, 32'h0, 32'h1 << IRQ_PHY_ERR, "IRQ_PHY_ERR after post-reset returns");
  pop_records(records);
  if (count_records(records, EV_PHY_STRAY) + count_records(records, EV_PHY_LOST) != 0)
    fail("post-reset returns were recorded as PHY errors");
  $display("RESULT reset_recovery round %0d: %0d post-reset returns, first ACT in cycles %0d and %0d, reset ended in %0d",
           round, post_reset_returns, first_act_cycle[0], first_act_cycle[1], reset_end_cycle);

  restore_after_reset();
  wait_quiet();
endtask

// A WR issues and rst_n is sampled low at the next edge: its data still reaches the PHY
task automatic reset_after_wr();
  line_t           line = make_line(1, 13, 777, 21);
  dram_loc_t       loc = line_to_loc(line);
  data_t           old_data = random_data();
  data_t           new_data = random_data();
  data_t           stored;
  int unsigned     commands_before;
  int unsigned     beats_before;

  write_line(8'h41, line, old_data);
  wait_host_idle();
  commands_before = wr_commands;
  beats_before = wr_data_beats;

  reset_on_wr_loc = loc;
  reset_on_wr_armed = 1;
  write_line(8'h42, line, new_data);
  while (rst_n) @(posedge clk);
  $display("[%0d] reset after the WR of cycle %0d", cycle, reset_on_wr_cycle);
  @(posedge clk);
  #1;
  u_axi.flush();
  model.reset();
  while (!rst_n) @(posedge clk);
  wait_cycles(WRDATA_DELAY + 2);

  if (wr_data_beats - beats_before != wr_commands - commands_before)
    fail($sformatf(
         "%0d WRs and %0d write-data beats around a reset one cycle after a WR",
         wr_commands - commands_before,
         wr_data_beats - beats_before
         ));

  // The line holds the write or the old data, never a clean line of other data
  stored = raw_to_data(u_dram.peek(loc.rank, loc.bank, loc.row, loc.col));
  if (stored == new_data) $display("RESULT reset_after_wr: the line holds the new write");
  else if (stored == old_data) $display("RESULT reset_after_wr: the line holds the old data");
  else fail("the line written one cycle before reset holds neither the write nor the old data");

  wait_recovered();
  restore_after_reset();
  model.preload(line, stored);
  read_line(8'h43, line);
  wait_quiet();
endtask

task automatic test_reset_recovery();
  watchdog_limit = 150_000;
  recovery_cold_check = 1;
  start(0);
  set_rd_latency(rd_latency + 3);
  init_phy();
  wait_recovered();
  make_hot_set(6, 8);
  u_axi.r_ready_pct = 80;

  for (int unsigned round = 0; round < 2; round++) reset_mid_refresh(round);
  reset_after_wr();

  u_axi.r_ready_pct = 100;
  foreach (hot_lines[i]) write_line(8'h51, hot_lines[i], random_data());
  foreach (hot_lines[i]) read_line(8'h52, hot_lines[i]);
  wait_host_idle();
  check_backdoor();
  if (wr_data_beats != wr_commands)
    fail($sformatf("%0d WR commands and %0d write-data beats", wr_commands, wr_data_beats));
endtask
