// Row-hit reads without auto-precharge: every line is read once and returns once
task automatic test_rowhit_no_duplicate();
  line_t lines[$];
  int unsigned rounds = 2;

  watchdog_limit = 300_000;
  start();
  u_axi.r_ready_pct = 60;
  for (int unsigned round = 0; round < rounds; round++) begin
    for (int unsigned bank = 0; bank < 16; bank++) begin
      line_t base = make_line(bank % 2, 2 * bank, 500 + bank, 0);
      u_axi.read(8'h10 + 8'(bank), line_addr(base), 8'd15);
      u_axi.read(8'h30 + 8'(bank), line_addr(base + 16), 8'd15);
      for (int unsigned col = 32; col < 40; col++) read_line(8'h50 + 8'(col), base + line_t'(col));
      if (round == 0)
        for (int unsigned col = 0; col < 40; col++) lines.push_back(base + line_t'(col));
      throttle(8);
    end
    wait_quiet();
  end
  wait_host_idle();

  foreach (lines[i])
    if (u_mon.reads_of(lines[i]) != rounds)
      fail($sformatf(
           "line 0x%07h was read %0d times from the DRAM for %0d requests",
           lines[i],
           u_mon.reads_of(
               lines[i]
           ),
           rounds
           ));
  if (u_mon.rd_no_ap == 0)
    fail("no RD without auto-precharge, so the row-hit case was not reached");
  if (model.r_beats != rounds * lines.size())
    fail($sformatf("%0d R beats for %0d lines", model.r_beats, rounds * lines.size()));
endtask
