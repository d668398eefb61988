// Sustained stray read-data valids under read load. Every stray valid is a PHY error event,
// and each one must end as a record, a record dropped for a full record FIFO, or an event
// dropped for a full host event queue, which CNT_EVENT_DROP and IRQ_EVENT_DROP report.
localparam logic [11:0] EVENT_DROP_OFFSET = 12'h0B8;

task automatic test_phy_fault_storm();
  line_t       lines          [$];
  record_t     records        [$];
  int unsigned returns_before;
  int unsigned reads_before;
  int unsigned strays;
  int unsigned phy_errors;
  int unsigned event_drops;
  int unsigned record_drops;
  int unsigned recorded;
  logic [31:0] int_status;

  watchdog_limit = 300_000;
  start();
  preload_lines(lines, 64);
  reg_write(REG_CNT_CLEAR, 32'h0);
  clear_interrupts();
  returns_before = u_mon.rd_returns;
  reads_before = u_mon.rd_total;

  // A stray valid is placed in every cycle without a real return, in bursts of 200 cycles
  fork
    read_load(lines, 1200);
    begin
      for (int unsigned storm = 0; storm < 4; storm++) begin
        wait_cycles(300);
        repeat (200) begin
          u_dram.inject_stray_valid();
          @(posedge clk);
        end
      end
    end
  join
  wait_host_idle();

  strays = (u_mon.rd_returns - returns_before) - (u_mon.rd_total - reads_before);
  reg_field(REG_CNT_PHY_ERR, 0, 16, phy_errors);
  reg_field(EVENT_DROP_OFFSET, 0, 16, event_drops);
  reg_field(REG_REC_STATUS, 16, 16, record_drops);
  reg_read(REG_INT_STATUS, int_status);
  pop_records(records, 256);
  recorded = count_records(records, EV_PHY_STRAY);
  $display(
      "RESULT phy_fault_storm: %0d stray valids, CNT_PHY_ERR %0d, %0d records, %0d record drops, CNT_EVENT_DROP %0d, INT_STATUS 0x%04h",
      strays, phy_errors, recorded, record_drops, event_drops, int_status);

  if (strays == 0) fail("no stray valid reached the controller");
  if (recorded + record_drops + event_drops != strays)
    fail($sformatf(
         "%0d stray valids, but %0d records, %0d record drops and %0d event drops",
         strays,
         recorded,
         record_drops,
         event_drops
         ));

  // CNT_PHY_ERR may count at the source or only events that passed the queue
  if (phy_errors != strays && phy_errors + event_drops != strays)
    fail($sformatf(
         "CNT_PHY_ERR %0d fits neither %0d stray valids nor %0d less %0d event drops",
         phy_errors,
         strays,
         strays,
         event_drops
         ));
  if ((event_drops != 0) != int_status[IRQ_EVENT_DROP])
    fail($sformatf("CNT_EVENT_DROP %0d with INT_STATUS.EVENT_DROP %0d", event_drops,
                   int_status[IRQ_EVENT_DROP]));
  if (record_drops != 0 && !int_status[IRQ_REC_OVERFLOW])
    fail($sformatf("%0d records dropped without INT_STATUS.REC_OVERFLOW", record_drops));
  if (!int_status[IRQ_PHY_ERR]) fail("INT_STATUS.PHY_ERR clear after stray valids");
endtask
