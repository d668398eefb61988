// Reads of one bank group against WRs of another whose lines keep taking W beats

// A writer rewrites four lines of bank group 0 in rank 0 with full-line writes, so W beats often
// reach a slot whose WR is already in the tree. Reads of bank group 4 in the same rank wait
// meanwhile. A low high watermark keeps the rank in drains, and a short read age limit makes the
// reads overdue, so they compete with the WRs in the column compare. A sampled WR keeps its place
// whatever beats reach its line, so we count the rank steps at which group 0 offers a WR and the
// cycles in which a read of another group took the slot from it. The arbiter checker fails the
// run if the column slot is left empty while an entry is offered.
int unsigned withdraw_seen;
int unsigned withdraw_read_took;
bit          withdraw_watch = 0;

always @(posedge clk) begin
  if (rst_n && withdraw_watch) begin
    logic offered;
    cand_t next;
    offered = u_dut.u_sched.g_rank[0].u_arb.col_valid[0] &&
        u_dut.u_sched.g_rank[0].u_arb.col_group_q[0].cand.cmd == CMD_WR;
    next = u_dut.u_sched.g_rank[0].u_arb.fin_next[FIN_COL];
    if (offered) begin
      withdraw_seen++;
      if (next.valid && next.cmd == CMD_RD && next.bank[BANK_W-1:BANK_W-BG_W] != '0)
        withdraw_read_took++;
    end
  end
end

task automatic test_wr_withdraw_read();
  localparam int unsigned WRITE_LINES = 4;
  localparam int unsigned READ_BANK = 4 * BANKS_PER_GROUP + 1;
  localparam int unsigned OPERATIONS = 4000;
  localparam int unsigned MIN_TAKEN = 20;
  line_t writes[$];
  line_t reads[$];

  watchdog_limit = 400_000;
  start();
  set_blacklist_enable(0);
  wait_recovered();
  set_refresh(0, 0, ref_postpone);

  // WQ_HIGH 2, WQ_LOW 0, WR_AGE_LIMIT 64; RD_AGE_LIMIT 16
  reg_write(REG_SCHED_WM, 32'h0040_0002);
  reg_write(REG_READ_AGE, 32'h0000_0010);

  for (int unsigned i = 0; i < WRITE_LINES; i++) writes.push_back(make_line(0, i, 300 + i, 8 + i));
  for (int unsigned i = 0; i < 16; i++) reads.push_back(make_line(0, READ_BANK, 500 + i % 4, i));

  withdraw_seen = 0;
  withdraw_read_took = 0;
  withdraw_watch = 1;
  for (int unsigned n = 0; n < OPERATIONS; n++) begin
    throttle(6);
    write_line(8'h10 + 8'(rand_below(2)), writes[rand_below(WRITE_LINES)], random_data());
    if (rand_pct(30)) read_line(8'h40 + 8'(rand_below(4)), reads[rand_below(reads.size())]);
  end
  wait_quiet();
  withdraw_watch = 0;
  foreach (writes[i]) read_line(8'h30, writes[i]);
  wait_host_idle();
  check_backdoor();

  $display("RESULT wr_withdraw_read: group 0 of rank 0 offered a WR at %0d rank steps, a read of another group took the slot at %0d",
           withdraw_seen, withdraw_read_took);
  if (withdraw_read_took < MIN_TAKEN)
    fail($sformatf(
         "a read of another bank group took the slot from an offered WR only %0d times (%0d offers), below %0d",
         withdraw_read_took,
         withdraw_seen,
         MIN_TAKEN
         ));
endtask
