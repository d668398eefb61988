// Sampler rate from the first ACTs after reset and after zero seeds, status bits and interrupt

localparam int unsigned SAMPLER_TEST_PROB = 8192;
localparam int unsigned SAMPLER_TEST_FIRST = 64;
localparam int unsigned SAMPLER_TEST_READS = 400;

// Random single-line reads, one ACT each, with the table kept from posting. Every sampled ACT
// blocks its bank until its DRFM, so the DRFMs count the sampled ACTs. The first reads go out at
// once, so that their ACTs fall in the first cycles after the reset or seed load, and are judged
// on their own before the rest. At PROB 8192 the count over n ACTs has mean n / 8 and standard
// deviation sqrt(n x 7 / 64), and the accepted band is four deviations on each side. A sampler
// whose low bits start near zero samples nearly every early ACT and fails the first band.
task automatic sampler_band(string what, int unsigned acts, int unsigned drfm);
  real expected = real'(acts) * SAMPLER_TEST_PROB / 65536.0;
  real deviation = $sqrt(expected * (1.0 - SAMPLER_TEST_PROB / 65536.0));
  $display("RESULT %s: %0d DRFM for %0d ACT %s, expected %0.1f +- %0.1f", test_name, drfm, acts,
           what, expected, deviation);
  if (real'(drfm) > expected + 4.0 * deviation || real'(drfm) < expected - 4.0 * deviation)
    fail($sformatf("%0d DRFM for %0d ACT %s at PROB %0d, expected %0.1f +- %0.1f", drfm, acts,
                   what, SAMPLER_TEST_PROB, expected, 4.0 * deviation));
endtask

task automatic sampler_rate_check(string what);
  int unsigned acts_before = u_mon.act_total;
  int unsigned drfm_before = u_dram.cnt_drfm;
  int unsigned first_acts;
  int unsigned first_drfm;
  int unsigned acts;

  for (int unsigned i = 0; i < SAMPLER_TEST_FIRST; i++)
    read_line(8'(rand_below(64)), line_t'(rand32()));
  wait_host_idle();
  first_acts = u_mon.act_total - acts_before;
  first_drfm = u_dram.cnt_drfm - drfm_before;
  if (first_acts < SAMPLER_TEST_FIRST * 3 / 4)
    fail($sformatf("only %0d ACT in the first reads %s", first_acts, what));
  else sampler_band({"first ", what}, first_acts, first_drfm);

  for (int unsigned i = SAMPLER_TEST_FIRST; i < SAMPLER_TEST_READS; i++) begin
    throttle(6);
    read_line(8'(rand_below(64)), line_t'(rand32()));
  end
  wait_host_idle();
  acts = u_mon.act_total - acts_before;
  if (acts < SAMPLER_TEST_READS * 3 / 4)
    fail($sformatf("only %0d ACT %s, too few to judge the sampler", acts, what));
  else sampler_band(what, acts, u_dram.cnt_drfm - drfm_before);
endtask

task automatic sampler_setup();
  reg_write(HAMMER_REG_POST_LEVEL, HAMMER_POST_LEVEL_MAX);
  reg_write(REG_SAMPLER_PROB, SAMPLER_TEST_PROB);
  reg_write(REG_CNT_CLEAR, 32'h0);
endtask

// From the reset seeds, straight after start
task automatic test_sampler_reset_rate();
  watchdog_limit = 200_000;
  start();
  sampler_setup();
  sampler_rate_check("from reset");
endtask

task automatic test_sampler_zero_seed();
  logic [31:0] int_status_b;
  logic        irq_b;

  watchdog_limit = 200_000;
  start();
  sampler_setup();
  clear_interrupts();

  reg_write(REG_SEED_A, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_A_ZERO, 32'h1 << STATUS_SEED_A_ZERO,
             "STATUS after a zero SEED_A");
  expect_interrupt(IRQ_SEED_ZERO, "SEED_A written with 0");
  clear_interrupts();
  if (irq !== 1'b0) fail("irq stays high after IRQ_SEED_ZERO was cleared");

  // SEED_A_ZERO is still set here, and the second zero write must set the interrupt again. Its
  // check is left to the end, so that a failure there does not hide the rate check.
  reg_write(REG_SEED_B, 32'h0);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h1 << STATUS_SEED_B_ZERO, 32'h1 << STATUS_SEED_B_ZERO,
             "STATUS after a zero SEED_B");
  reg_read(REG_INT_STATUS, int_status_b);
  irq_b = irq;
  clear_interrupts();

  // Zero seeds load the reset values, so the rate holds from the first ACT after the writes
  sampler_rate_check("after zero seeds");

  if (!int_status_b[IRQ_SEED_ZERO] || irq_b !== 1'b1)
    fail($sformatf("SEED_B written with 0: INT_STATUS 0x%03h, irq %b", int_status_b, irq_b));

  // A non-zero seed clears the status bits
  reg_write(REG_SEED_A, 32'h1234_5678);
  reg_write(REG_SEED_B, 32'h9ABC_DEF1);
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h0, (32'h1 << STATUS_SEED_A_ZERO) | (32'h1 << STATUS_SEED_B_ZERO),
             "STATUS after non-zero seeds");
endtask
