// rst_n pulsed with traffic in flight and the DRAM initialized, then state rebuilt and checked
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

    // Short resets, so that DRAM rules and refresh busy times span them
    reset_dut(WRDATA_DELAY + 2 + rand_below(20));
    reg_expect(REG_CTRL, CTRL_RESET, 32'hFFFF_FFFF, "CTRL after reset");
    reg_expect(REG_HOST_CFG, HOST_CFG_RESET, 32'hFFFF_FFFF, "HOST_CFG after reset");
    reg_expect(REG_INT_STATUS, 32'h0, 32'hFFFF_FFFF, "INT_STATUS after reset");
    reg_expect(REG_COMMIT, 32'h0, 32'hFFFF_FFFF, "COMMIT after reset");
    reg_expect(REG_REC_STATUS, 32'h0, 32'hFFFF_FFFF, "REC_STATUS after reset");
    reg_expect(REG_CNT_AXI_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_AXI_ERR after reset");
    reg_expect(REG_CNT_PHY_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_PHY_ERR after reset");

    // Requests queued before the enable wait for it
    foreach (hot_lines[i]) write_line(8'h10 + 8'(i % 8), hot_lines[i], random_data());
    wait_cycles(200);
    restore_after_reset();
    foreach (hot_lines[i]) read_line(8'h20 + 8'(i % 8), hot_lines[i]);
    wait_quiet();
  end

  // No read after reset went missing or was taken as stray
  reg_expect(REG_CNT_PHY_ERR, 32'h0, 32'hFFFF_FFFF, "CNT_PHY_ERR after the last round");

  traffic.operations = 600;
  random_traffic(traffic);
  wait_host_idle();
  check_backdoor();
  $display("RESULT reset_under_traffic: %0d WR commands, %0d write-data beats, %0d beats from the unknown power-on stages",
           wr_commands, wr_data_beats, power_on_wr_beats);
  if (wr_data_beats != wr_commands)
    fail($sformatf("%0d WR commands and %0d write-data beats", wr_commands, wr_data_beats));
endtask
