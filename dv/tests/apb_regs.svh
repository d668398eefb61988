// Register map: reset values, access types, strobes and PSLVERR
task automatic test_apb_regs();
  reg_desc_t          table_list[$];
  record_t            records   [$];
  int unsigned        owed;
  logic        [31:0] value;
  logic               error;
  logic        [11:0] unmapped  [$];
  logic        [31:0] patterns  [3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C};

  reset_dut();
  register_table(table_list);

  // Reset values and unlisted bits
  foreach (table_list[i]) begin
    reg_desc_t entry = table_list[i];
    u_apb.read_err(entry.offset, value, error);
    if (error) fail($sformatf("PSLVERR reading %s at 0x%03h", entry.name, entry.offset));
    if (entry.check_reset && (value & entry.mask) !== (entry.reset & entry.mask))
      fail($sformatf(
           "%s resets to 0x%08h, expected 0x%08h", entry.name, value & entry.mask, entry.reset));
    if ((value & ~entry.mask) != 0)
      fail($sformatf("%s reads 0x%08h with bits set outside its fields", entry.name, value));
  end

  // A power-up reset starts in recovery and owes no refresh
  reg_expect(REG_STATUS, (32'h1 << STATUS_HOST_IDLE) | (32'h1 << STATUS_RECOVERY), STATUS_MASK,
             "STATUS at reset");

  // Read-only registers ignore writes, checked before the RW patterns below can start any
  // unit counting (a WQ_HIGH of 0, for example, starts drains)
  foreach (table_list[i]) begin
    reg_desc_t entry = table_list[i];
    if (entry.access != ACC_RO || !entry.check_reset || entry.offset == REG_STATUS) continue;
    u_apb.write_err(entry.offset, ~entry.reset, 4'hF, error);
    if (error) fail($sformatf("PSLVERR writing read-only %s", entry.name));
    reg_expect(entry.offset, entry.reset, entry.mask, {entry.name, " after a write"});
  end

  // RW registers hold what is written, field by field
  foreach (table_list[i]) begin
    reg_desc_t entry = table_list[i];
    if (entry.access != ACC_RW || entry.offset == REG_SEED_A || entry.offset == REG_SEED_B ||
        entry.offset == REG_POST_LEVEL || entry.offset == REG_RAA_CFG || entry.offset == REG_HIT_LIMIT)
      continue;
    foreach (patterns[p]) begin
      u_apb.write_err(entry.offset, patterns[p], 4'hF, error);
      if (error) fail($sformatf("PSLVERR writing %s", entry.name));
      reg_expect(entry.offset, patterns[p], entry.mask, {entry.name, " readback"});
      u_apb.read(entry.offset, value);
      if ((value & ~entry.mask) != 0)
        fail($sformatf(
             "%s reads 0x%08h after writing 0x%08h, bits outside its fields",
             entry.name,
             value,
             patterns[p]
             ));
    end
    reg_write(entry.offset, entry.reset);
  end

  // HIT_LIMIT holds every ROW_HIT and any MAINT_HIT inside the postponement limit, and a larger
  // MAINT_HIT is refused
  foreach (patterns[p]) begin
    logic [31:0] taken = (patterns[p] & 32'hFFFF_00FF) | 32'h0000_0100;
    u_apb.write_err(REG_HIT_LIMIT, taken, 4'hF, error);
    if (error) fail($sformatf("PSLVERR writing HIT_LIMIT with 0x%08h", taken));
    reg_expect(REG_HIT_LIMIT, taken, 32'h0000_FFFF, "HIT_LIMIT readback");
  end
  reg_write(REG_HIT_LIMIT, HIT_LIMIT_RESET);
  limit_expect_refused(REG_HIT_LIMIT, 32'h0000_FF10, 4'hF, "HIT_LIMIT with MAINT_HIT 255 at the default set");

  // Writes that the register map ignores
  reg_write(REG_RAA_CFG, 32'h0123_0045);
  reg_expect(REG_RAA_CFG, 32'h0123_0045, 32'h03FF_00FF, "RAA_CFG readback");
  reg_write(REG_RAA_CFG, 32'h0100_0000);
  reg_expect(REG_RAA_CFG, 32'h0123_0045, 32'h03FF_00FF, "RAA_CFG with RAAIMT 0");
  reg_write(REG_RAA_CFG, 32'h00C0_0040);
  reg_write(REG_POST_LEVEL, 32'hFFFF_FFFF);
  reg_expect(REG_POST_LEVEL, 32'h000F_FFFF, 32'hFFFF_FFFF, "POST_LEVEL of all ones");
  reg_write(REG_POST_LEVEL, 32'd255);
  reg_expect(REG_POST_LEVEL, 32'd255, 32'hFFFF_FFFF, "POST_LEVEL readback");
  reg_write(REG_POST_LEVEL, 32'h0);
  reg_expect(REG_POST_LEVEL, 32'd255, 32'hFFFF_FFFF, "POST_LEVEL after a write of 0");
  reg_write(REG_POST_LEVEL, 32'd504);

  // The active set is untouched by shadow writes
  for (int unsigned i = 0; i < TIMING_REGS; i++)
    reg_expect(REG_A_BASE + 12'(4 * i), timing_word(TIMING_DEFAULT, 12'(4 * i)), timing_mask(
               12'(4 * i)), "active set after shadow writes");

  // Byte strobes
  u_apb.write_err(REG_CTRL, 32'h0, 4'b0010, error);
  reg_expect(REG_CTRL, 32'h0000_00BD, 32'hFFFF_FFFF, "CTRL after a byte-1 write of 0");
  reg_write(REG_CTRL, CTRL_RESET);
  u_apb.write_err(REG_PATROL_INTERVAL, 32'h00AB_CDEF, 4'b0100, error);
  reg_expect(REG_PATROL_INTERVAL, 32'h00AB_1000, 32'hFFFF_FFFF,
             "PATROL_INTERVAL after a byte-2 write");
  reg_write(REG_PATROL_INTERVAL, 32'h0000_1000);
  u_apb.write_err(REG_BLACKLIST, 32'h2345_6789, 4'b1001, error);
  reg_expect(REG_BLACKLIST, 32'h2300_0089, 32'hFFFF_FFFF, "BLACKLIST after bytes 0 and 3");
  reg_write(REG_BLACKLIST, BLACKLIST_RESET);
  u_apb.write_err(REG_DRAIN_CFG, 32'h00AB_CDEF, 4'b0010, error);
  reg_expect(REG_DRAIN_CFG, 32'h0008_CD20, 32'hFFFF_FFFF, "DRAIN_CFG after a byte-1 write");
  reg_write(REG_DRAIN_CFG, DRAIN_CFG_RESET);
  u_apb.write_err(REG_HIT_LIMIT, 32'h0000_3344, 4'b0001, error);
  reg_expect(REG_HIT_LIMIT, 32'h0000_0444, 32'hFFFF_FFFF, "HIT_LIMIT after a byte-0 write");
  reg_write(REG_HIT_LIMIT, HIT_LIMIT_RESET);

  // Unmapped and unaligned offsets
  unmapped = '{
      12'h018,
      12'h01C,
      12'h074,
      12'h07C,
      12'h0D4,
      12'h0FC,
      12'h130,
      12'h13C,
      12'h170,
      12'h400,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h105,
      12'h146
  };
  foreach (unmapped[i]) begin
    u_apb.read_err(unmapped[i], value, error);
    if (!error) fail($sformatf("no PSLVERR reading offset 0x%03h", unmapped[i]));
    if (value != 0) fail($sformatf("offset 0x%03h reads 0x%08h with PSLVERR", unmapped[i], value));
    u_apb.write_err(unmapped[i], 32'hFFFF_FFFF, 4'hF, error);
    if (!error) fail($sformatf("no PSLVERR writing offset 0x%03h", unmapped[i]));
  end
  u_apb.write_err(12'h006, 32'h0, 4'hF, error);
  reg_expect(REG_CTRL, CTRL_RESET, 32'hFFFF_FFFF, "CTRL after an unaligned write next to it");

  // Write-only registers read 0
  reg_expect(REG_REC_POP, 32'h0, 32'hFFFF_FFFF, "REC_POP");
  reg_expect(REG_CNT_CLEAR, 32'h0, 32'hFFFF_FFFF, "CNT_CLEAR");
  if (irq !== 1'b0) fail("irq high after register accesses with no event");

  // Device marking by software
  reg_write(REG_MARK, (32'h1 << MARK_SET) | (32'h1 << MARK_RANK) | (32'd5 << MARK_DEVICE));
  reg_expect(REG_MARK, 32'h0000_5100, 32'h0000_F1F1, "MARK after setting rank 1 device 5");
  reg_write(REG_MARK, (32'h1 << MARK_SET) | (32'd9 << MARK_DEVICE));
  reg_expect(REG_MARK, 32'h0000_5191, 32'h0000_F1F1, "MARK after setting rank 0 device 9");
  reg_write(REG_MARK, (32'h1 << MARK_CLEAR) | (32'h1 << MARK_RANK));
  reg_expect(REG_MARK, 32'h0000_0091, 32'h0000_01F1, "MARK after clearing rank 1");
  reg_write(REG_MARK, 32'h1 << MARK_CLEAR);
  reg_expect(REG_MARK, 32'h0, 32'h0000_0101, "MARK after clearing rank 0");
  clear_interrupts();
  pop_records(records);

  // Commit of an unchanged set, then traffic
  init_phy();
  enable_scheduling();
  reg_write(REG_HOST_CFG, HOST_CFG_RESET);
  commit_timing(TIMING_DEFAULT);
  for (int unsigned i = 0; i < 8; i++) write_line(8'h01, make_line(i % 2, i, i, i), random_data());
  for (int unsigned i = 0; i < 8; i++) read_line(8'h02, make_line(i % 2, i, i, i));
  wait_quiet();
  for (int unsigned rank = 0; rank < RANKS; rank++) begin
    reg_field(REG_STATUS, 16 + 4 * rank, 4, owed);
    if (owed > ref_postpone + 1)
      fail($sformatf("STATUS.OWED_R%0d reads %0d, above POSTPONE + 1", rank, owed));
  end

  // Zero sampler seeds
  reg_write(REG_SEED_A, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_A_ZERO, 32'h1 << STATUS_SEED_A_ZERO, "SEED_A zero");
  expect_interrupt(IRQ_SEED_ZERO, "SEED_A written with 0");
  clear_interrupts();
  if (irq !== 1'b0) fail("irq stays high after IRQ_SEED_ZERO was cleared");
  reg_write(REG_SEED_B, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_B_ZERO, 32'h1 << STATUS_SEED_B_ZERO, "SEED_B zero");
  expect_interrupt(IRQ_SEED_ZERO, "SEED_B written with 0");
  clear_interrupts();
  reg_write(REG_SEED_A, 32'h1234_5678);
  reg_expect(REG_SEED_A, 32'h1234_5678, 32'hFFFF_FFFF, "SEED_A readback");
  reg_write(REG_SEED_B, 32'h8765_4321);
  reg_expect(REG_SEED_B, 32'h8765_4321, 32'hFFFF_FFFF, "SEED_B readback");

endtask
