// Stray and lost read-data valids under continuous read load
task automatic preload_lines(ref line_t lines[$], input int unsigned count);
  lines.delete();
  for (int unsigned i = 0; i < count; i++) begin
    lines.push_back(make_line(i % 2, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128)
                    ));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
endtask

task automatic read_load(ref line_t lines[$], input int unsigned reads);
  for (int unsigned n = 0; n < reads; n++) begin
    throttle(6);
    read_line(8'(rand_below(64)), lines[rand_below(lines.size())]);
  end
endtask

task automatic test_phy_stray_valid();
  line_t       lines          [$];
  record_t     records        [$];
  int unsigned injections = 3;

  watchdog_limit = 300_000;
  start();
  preload_lines(lines, 64);
  fork
    read_load(lines, 1500);
    begin
      for (int unsigned i = 0; i < injections; i++) begin
        wait_cycles(400);
        u_dram.inject_stray_valid();
      end
    end
  join
  wait_host_idle();

  reg_expect(REG_CNT_PHY_ERR, injections, 32'h0000_FFFF, "CNT_PHY_ERR after stray valids");
  expect_interrupt(IRQ_PHY_ERR, "stray read-data valid");
  pop_records(records);
  if (count_records(records, EV_PHY_STRAY) != injections)
    fail($sformatf(
         "%0d PHY_STRAY records for %0d stray valids",
         count_records(
             records, EV_PHY_STRAY
         ),
         injections
         ));
  if (count_records(records, EV_PHY_STRAY, '0) != injections)
    fail("a PHY_STRAY record has an address other than 0");
endtask

task automatic test_phy_lost_valid();
  line_t   lines  [$];
  record_t records[$];

  watchdog_limit = 300_000;
  start();
  preload_lines(lines, 64);
  model.poison_budget = 1;
  expected_poison = 1;
  fork
    read_load(lines, 1500);
    begin
      wait_cycles(500);
      u_dram.drop_next_return();
    end
  join
  wait_host_idle();

  reg_expect(REG_CNT_PHY_ERR, 32'd1, 32'h0000_FFFF, "CNT_PHY_ERR after a lost valid");
  expect_interrupt(IRQ_PHY_ERR, "lost read-data valid");
  pop_records(records);
  if (count_records(records, EV_PHY_LOST) != 1)
    fail($sformatf("%0d PHY_LOST records for one lost valid", count_records(records, EV_PHY_LOST)));
  if (model.poison_lines.size() == 1 && count_records(
          records, EV_PHY_LOST, line_addr(model.poison_lines[0])
      ) != 1)
    fail("the PHY_LOST record does not name the poisoned line");
endtask
