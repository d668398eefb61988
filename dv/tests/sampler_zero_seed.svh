// Zero sampler seeds: status bits, interrupt, and a sampler that still draws
task automatic test_sampler_zero_seed();
  int unsigned        acts_before;
  int unsigned        acts;
  int unsigned        drfm;
  logic        [31:0] int_status_b;
  logic               irq_b;

  watchdog_limit = 200_000;
  start();
  clear_interrupts();

  reg_write(REG_SEED_A, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_A_ZERO, 32'h1 << STATUS_SEED_A_ZERO,
             "STATUS after a zero SEED_A");
  expect_interrupt(IRQ_SEED_ZERO, "SEED_A written with 0");
  clear_interrupts();
  if (irq !== 1'b0) fail("irq stays high after IRQ_SEED_ZERO was cleared");

  // SEED_A_ZERO is still set here, and the rise of SEED_B_ZERO must set the interrupt again.
  // Its check is left to the end, so that a failure there does not hide the sampler check.
  reg_write(REG_SEED_B, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_B_ZERO, 32'h1 << STATUS_SEED_B_ZERO,
             "STATUS after a zero SEED_B");
  reg_read(REG_INT_STATUS, int_status_b);
  irq_b = irq;
  clear_interrupts();

  // At PROB 1 an ACT is sampled with probability 1/65536. A sampler stuck at zero would
  // sample every ACT, so a few hundred ACTs must give next to no DRFM. The fixed seed has a
  // single bit set, and the low bits of both LFSRs stay zero for some cycles after the load,
  // so we let them run for 2,000 cycles first.
  wait_cycles(2000);
  reg_write(REG_SAMPLER_PROB, 32'd1);
  reg_write(REG_CNT_CLEAR, 32'h0);
  acts_before = u_mon.act_total;
  for (int unsigned i = 0; i < 600; i++) begin
    throttle(6);
    read_line(8'(rand_below(64)), line_t'(rand32()));
  end
  wait_host_idle();
  acts = u_mon.act_total - acts_before;
  reg_field(REG_CNT_DRFM, 0, 16, drfm);
  $display("RESULT sampler_zero_seed: %0d DRFM for %0d ACT at PROB 1 after zero seeds", drfm, acts);
  if (acts < 400) fail($sformatf("only %0d ACT, too few to judge the sampler", acts));
  if (drfm > 4) fail($sformatf("%0d DRFM for %0d ACT at PROB 1 after zero seeds", drfm, acts));
  if (!int_status_b[IRQ_SEED_ZERO] || irq_b !== 1'b1)
    fail($sformatf("SEED_B written with 0: INT_STATUS 0x%03h, irq %b", int_status_b, irq_b));
endtask
