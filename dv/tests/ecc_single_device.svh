// One device of a line corrupted, on every device position of both ranks
task automatic test_ecc_single_device();
  record_t     records             [$];
  int unsigned corrected_lines = 0;

  watchdog_limit = 400_000;
  start();
  for (int unsigned rank = 0; rank < RANKS; rank++) begin
    for (int unsigned device = 0; device < DEVICES; device++) begin
      line_t line = make_line(rank, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128));
      dram_loc_t loc = line_to_loc(line);
      write_line(8'h01, line, random_data());
      wait_host_idle();
      u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, device_mask(1 << device));
      model.set_fault(line, FAULT_CORRECTABLE);
      read_line(8'h02, line);
      wait_host_idle();
      corrected_lines++;

      expect_interrupt(IRQ_CORRECTED, $sformatf("corrected read, rank %0d device %0d", rank, device
                       ));
      pop_records(records);
      if (count_records(records, EV_CORRECTED, line_addr(line)) == 0)
        fail($sformatf("no CORRECTED record for rank %0d device %0d", rank, device));
      foreach (records[i])
      if (records[i].kind == EV_CORRECTED && records[i].addr == line_addr(
              line
          ) && (records[i].dev_mask != (10'd1 << device) || records[i].rank != rank))
        fail($sformatf(
             "CORRECTED record rank %0d mask 0x%03h, expected rank %0d mask 0x%03h",
             records[i].rank,
             records[i].dev_mask,
             rank,
             10'd1 << device
             ));
      if (model.slverr_beats != 0) fail("SLVERR on a line with one corrupted device");
      clear_interrupts();
    end
  end
  reg_expect(REG_CNT_UNCORR, 32'h0, 32'h0000_FFFF, "CNT_UNCORR");
endtask
