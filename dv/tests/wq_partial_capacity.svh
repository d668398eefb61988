// Partial writes that wait in the write queue before scheduling is enabled

localparam int unsigned CAPACITY_LINES = 32;
localparam int unsigned CAPACITY_BURSTS = 36;
localparam int unsigned CAPACITY_WINDOW = 400;

bit              capacity_watch = 0;
bit              capacity_held = 0;
bit              capacity_started;
bit              capacity_offered;
longint unsigned capacity_release;
longint unsigned capacity_first_valid;
int unsigned     capacity_aw;
int unsigned     capacity_w;
int unsigned     capacity_b;
int unsigned     capacity_b_okay;
int unsigned     capacity_held_aw;
int unsigned     capacity_held_w;
int unsigned     capacity_held_b;
int unsigned     capacity_aw_gaps;
longint unsigned capacity_aw_cycles   [$];

// Handshakes at the ports, in cycles from the first edge that samples rst_n high.
// capacity_held covers the cycles before the CTRL write that sets SCHED_ENABLE, and an AWVALID
// low cycle there while bursts are left is a stimulus fault.
always @(posedge clk) begin
  if (rst_n && capacity_watch) begin
    if (!capacity_started) begin
      capacity_started = 1;
      capacity_release = cycle;
    end
    if (s_axi_awvalid && !capacity_offered) begin
      capacity_offered = 1;
      capacity_first_valid = cycle - capacity_release;
    end
    if (capacity_held && capacity_offered && !s_axi_awvalid && capacity_aw < CAPACITY_BURSTS)
      capacity_aw_gaps++;
    if (s_axi_awvalid && s_axi_awready) begin
      capacity_aw++;
      capacity_aw_cycles.push_back(cycle - capacity_release);
      if (capacity_held) capacity_held_aw++;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      capacity_w++;
      if (capacity_held) capacity_held_w++;
    end
    if (s_axi_bvalid && capacity_held) capacity_held_b++;
    if (s_axi_bvalid && s_axi_bready) begin
      capacity_b++;
      if (s_axi_bresp == RESP_OKAY) capacity_b_okay++;
    end
  end
end

// Reset with every burst of the round queued in the BFM, so that AWVALID rises in the first
// cycle after reset. phy_init_done is high from the first edge of the reset. With keep_data set
// the lines hold data written before with the controller idle, which the DRAM keeps, so the
// model takes it back after its reset.
task automatic capacity_reset(ref line_t lines[$], input strb_t strb[$], input bit keep_data);
  data_t kept[$];

  if (keep_data)
    foreach (lines[i]) begin
      data_t data;
      if (!model.known(lines[i], data)) fail($sformatf("line 0x%07h has no known data", lines[i]));
      kept.push_back(data);
    end

  phy_init_done <= 1'b1;
  @(posedge clk);
  reset_request <= 1'b1;
  @(posedge clk);
  #1;
  u_axi.flush();
  model.reset();
  foreach (kept[i]) model.preload(lines[i], kept[i]);
  u_dram.set_timing(timing_active);
  u_dram.set_rd_latency(rd_latency);
  u_dram.set_refresh(ref_enable, ref_same_bank, ref_postpone);
  wait_cycles(18);

  capacity_watch = 0;
  capacity_started = 0;
  capacity_offered = 0;
  capacity_aw = 0;
  capacity_w = 0;
  capacity_b = 0;
  capacity_b_okay = 0;
  capacity_held_aw = 0;
  capacity_held_w = 0;
  capacity_held_b = 0;
  capacity_aw_gaps = 0;
  capacity_aw_cycles.delete();
  foreach (lines[i]) write_line(req_id(1 + i % 4, i), lines[i], random_data(), strb[i]);

  @(posedge clk);
  reset_request <= 1'b0;
  dut_started = 1;
  capacity_held = 1;
  capacity_watch = 1;
endtask

task automatic capacity_round(int unsigned round, ref line_t lines[$], input strb_t strb[$],
                              input bit keep_data);
  logic  [31:0] ctrl;
  string        aw_text = "";

  capacity_reset(lines, strb, keep_data);
  wait_cycles(CAPACITY_WINDOW);

  // Scheduling held off
  reg_read(REG_CTRL, ctrl);
  if (ctrl !== CTRL_RESET)
    fail($sformatf(
         "round %0d: CTRL reads 0x%08h after reset, expected 0x%08h", round, ctrl, CTRL_RESET));
  capacity_held = 0;
  foreach (capacity_aw_cycles[i]) aw_text = {aw_text, $sformatf(" %0d", capacity_aw_cycles[i])};
  $display(
      "RESULT wq_partial_capacity: round %0d: %0d AW and %0d W handshakes and %0d BVALID cycles in the %0d cycles after reset with SCHED_ENABLE clear, AW handshakes in cycles after reset:%s",
      round, capacity_held_aw, capacity_held_w, capacity_held_b, cycle - capacity_release, aw_text);
  if (!capacity_offered || capacity_first_valid > 1)
    fail($sformatf(
         "round %0d: AWVALID not high in the first cycle after reset, so the stimulus missed its purpose",
         round
         ));
  if (capacity_aw_gaps != 0)
    fail($sformatf(
         "round %0d: AWVALID low in %0d cycles with bursts left, so the stimulus missed its purpose",
         round,
         capacity_aw_gaps
         ));
  if (capacity_held_aw != CAPACITY_LINES)
    fail($sformatf(
         "round %0d: %0d AW handshakes with SCHED_ENABLE clear, expected %0d (one per write-queue line)",
         round,
         capacity_held_aw,
         CAPACITY_LINES
         ));
  if (capacity_held_w != CAPACITY_LINES)
    fail($sformatf(
         "round %0d: %0d W handshakes with SCHED_ENABLE clear, expected %0d",
         round,
         capacity_held_w,
         CAPACITY_LINES
         ));
  if (capacity_held_b != 0)
    fail($sformatf(
         "round %0d: BVALID high in %0d cycles with SCHED_ENABLE clear", round, capacity_held_b));

  // Scheduling enabled
  ctrl[CTRL_SCHED_ENABLE] = 1'b1;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.SCHED_ENABLE");
  wait_quiet();
  if (capacity_aw != CAPACITY_BURSTS || capacity_w != CAPACITY_BURSTS)
    fail($sformatf(
         "round %0d: %0d AW and %0d W handshakes in all, expected %0d of each",
         round,
         capacity_aw,
         capacity_w,
         CAPACITY_BURSTS
         ));
  if (capacity_b != CAPACITY_BURSTS || capacity_b_okay != CAPACITY_BURSTS)
    fail($sformatf(
         "round %0d: %0d B responses, %0d of them OKAY, expected %0d OKAY",
         round,
         capacity_b,
         capacity_b_okay,
         CAPACITY_BURSTS
         ));
  $display(
      "RESULT wq_partial_capacity: round %0d: all %0d bursts answered OKAY by cycle %0d after reset",
      round, capacity_b, cycle - capacity_release);

  // Merged lines
  foreach (lines[i]) read_line(8'h30, lines[i]);
  wait_host_idle();
  check_backdoor();
endtask

// Round 0 starts from power-up with the lines never written, so their old bytes are zero, and
// strobes the low 8 bytes of each line. Round 1 fills the lines with random data, resets the
// controller with the DRAM kept and strobes a random partial set of bytes.
task automatic test_wq_partial_capacity();
  line_t lines[$];
  strb_t strb [$];

  for (int unsigned i = 0; i < CAPACITY_BURSTS; i++) begin
    lines.push_back(make_line(i % 2, (3 * (i / 2)) % BANKS_PER_RANK, 200 + 7 * i, (5 * i) % 128));
    strb.push_back(64'h0000_0000_0000_00FF);
  end
  capacity_round(0, lines, strb, 0);

  // Known old contents
  foreach (lines[i]) write_line(8'h31, lines[i], random_data());
  wait_host_idle();
  check_backdoor();

  foreach (strb[i]) begin
    strb[i] = random_strb();
    if (strb[i] == STRB_FULL) strb[i][0] = 1'b0;
  end
  capacity_round(1, lines, strb, 1);
  capacity_watch = 0;
endtask
