// rst_n asserted with traffic in flight, then state rebuilt and checked
task automatic test_reset_under_traffic();
  traffic_t traffic = default_traffic();
  bit stop = 0;

  watchdog_limit = 300_000;
  start();
  make_hot_set(4, 16);
  u_axi.r_ready_pct = 60;
  u_axi.b_ready_pct = 60;
  traffic.operations = 100_000;
  traffic.backlog = 12;

  for (int unsigned round = 0; round < 3; round++) begin
    stop = 0;
    fork
      begin
        for (int unsigned i = 0; i < traffic.operations && !stop; i++) begin
          throttle(traffic.backlog);
          if (!stop) random_request(traffic);
        end
      end
      begin
        wait_cycles(1500 + rand_below(1500));
        stop = 1;
      end
    join

    // The reset is held past the longest refresh busy time so that no DRAM rule spans it
    reset_dut(400);
    reg_expect(REG_CTRL, 32'h0000_01BD, 32'hFFFF_FFFF, "CTRL after reset");
    reg_expect(REG_HOST_CFG, 32'h0010_1000, 32'hFFFF_FFFF, "HOST_CFG after reset");
    reg_expect(REG_INT_STATUS, 32'h0, 32'hFFFF_FFFF, "INT_STATUS after reset");
    reg_expect(REG_COMMIT, 32'h0, 32'hFFFF_FFFF, "COMMIT after reset");
    reg_expect(REG_REC_STATUS, 32'h0, 32'hFFFF_FFFF, "REC_STATUS after reset");
    reg_expect(REG_CNT_AXI_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_AXI_ERR after reset");
    init_phy();

    // Rebuild the hot set and read it back
    foreach (hot_lines[i]) write_line(8'h10 + 8'(i % 8), hot_lines[i], random_data());
    foreach (hot_lines[i]) read_line(8'h20 + 8'(i % 8), hot_lines[i]);
    wait_quiet();
  end

  traffic.operations = 600;
  random_traffic(traffic);
  wait_host_idle();
  check_backdoor();
endtask
