// Patrol scrub pace against PATROL_INTERVAL with no other traffic

localparam int unsigned PATROL_TEST_INTERVAL = 1000;
localparam int unsigned PATROL_TEST_CYCLES = 20_000;

// Lines the patrol may ask for in a window of elapsed cycles, one per interval and one either side
function automatic bit patrol_pace_ok(longint unsigned elapsed, longint unsigned advance,
                                      int unsigned slack);
  longint unsigned low = elapsed / PATROL_TEST_INTERVAL;
  longint unsigned high = (elapsed + PATROL_TEST_INTERVAL - 1) / PATROL_TEST_INTERVAL;
  return advance + slack >= low && advance <= high + slack;
endfunction

task automatic test_patrol_interval();
  int unsigned     first_line;
  int unsigned     line;
  int unsigned     first_rds;
  int unsigned     stopped_line;
  int unsigned     scrub_writes;
  int unsigned     uncorr;
  longint unsigned first_cycle;
  longint unsigned at;
  longint unsigned elapsed;

  watchdog_limit = 100_000;
  start();
  wait_recovered();
  reg_write(REG_CNT_CLEAR, 32'h0);
  reg_write(REG_PATROL_INTERVAL, PATROL_TEST_INTERVAL);
  set_ctrl_bit(CTRL_PATROL_ENABLE, 1);

  // Skip the first interval, whose phase against the enable is free
  wait_cycles(PATROL_TEST_INTERVAL + 50);
  first_cycle = cycle;
  first_rds   = u_mon.rd_total;
  reg_field(REG_PATROL_LINE, 0, 29, first_line);

  // PATROL_LINE after every half interval
  while (cycle - first_cycle < PATROL_TEST_CYCLES && !verdict_given) begin
    wait_cycles(PATROL_TEST_INTERVAL / 2);
    at = cycle;
    reg_field(REG_PATROL_LINE, 0, 29, line);
    elapsed = at - first_cycle;
    if (!patrol_pace_ok(elapsed, line - first_line, 1))
      fail($sformatf(
           "PATROL_LINE advanced by %0d lines in %0d cycles at PATROL_INTERVAL %0d",
           line - first_line,
           elapsed,
           PATROL_TEST_INTERVAL
           ));
  end

  // Every patrol line is one RD on the PHY, and nothing else reads
  elapsed = cycle - first_cycle;
  $display("RESULT patrol_interval: PATROL_LINE %0d to %0d, %0d RD on the PHY in %0d cycles",
           first_line, line, u_mon.rd_total - first_rds, elapsed);
  if (!patrol_pace_ok(elapsed, u_mon.rd_total - first_rds, 2))
    fail($sformatf(
         "%0d RD on the PHY in %0d cycles of patrol at PATROL_INTERVAL %0d",
         u_mon.rd_total - first_rds,
         elapsed,
         PATROL_TEST_INTERVAL
         ));

  // The patrol stops with its enable, apart from a line already asked for
  set_ctrl_bit(CTRL_PATROL_ENABLE, 0);
  wait_cycles(50);
  reg_field(REG_PATROL_LINE, 0, 29, stopped_line);
  wait_cycles(3 * PATROL_TEST_INTERVAL);
  reg_field(REG_PATROL_LINE, 0, 29, line);
  if (line > stopped_line + 1)
    fail($sformatf("PATROL_LINE moved from %0d to %0d with PATROL_ENABLE clear", stopped_line, line
         ));

  // Lines never written read as the zero codeword, so nothing is corrected
  reg_field(REG_CNT_SCRUB_WRITE, 0, 16, scrub_writes);
  reg_field(REG_CNT_UNCORR, 0, 16, uncorr);
  if (scrub_writes != 0 || uncorr != 0)
    fail($sformatf(
         "patrol over clean lines gave CNT_SCRUB_WRITE %0d and CNT_UNCORR %0d", scrub_writes, uncorr
         ));
endtask
