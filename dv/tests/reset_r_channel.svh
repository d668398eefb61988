// RID and RRESP after reset, before the first read

// An unreset flop shows its random initial value in our simulator, which has no unknown value.
// We compare what RID and RRESP read after the power-up reset with what they read after a
// controller reset that followed reads of another ID and response, which catches storage that
// the reads overwrite. Storage that no read reaches keeps its initial value through both resets,
// so the test also starts a second copy of this testbench from another random initial state
// and hands it our values, because one run never sees two initial states.
localparam int unsigned R_RESET_READS = 80;
localparam int unsigned R_RESET_ERROR_READS = 8;

typedef struct {
  logic [AXI_ID_W-1:0] rid;
  logic [1:0]          rresp;
  longint unsigned     first;
  longint unsigned     last;
  int unsigned         changes;
  bit                  taken;
} r_reset_view_t;

bit            r_reset_watch = 0;
bit            r_reset_open = 0;
int unsigned   r_reset_index = 0;
r_reset_view_t r_reset_views[$];

// From the first cycle out of reset until the first AR or RVALID
always @(posedge clk) begin
  if (r_reset_watch) begin
    if (!rst_n) begin
      r_reset_open = 0;
    end else if (!r_reset_open && r_reset_views.size() == r_reset_index) begin
      r_reset_views.push_back('{s_axi_rid, s_axi_rresp, cycle, cycle, 0, 1});
      r_reset_open = 1;
    end else if (r_reset_open) begin
      if (s_axi_arvalid || s_axi_rvalid) begin
        r_reset_open = 0;
        r_reset_index++;
      end else begin
        if ({s_axi_rid, s_axi_rresp} != {r_reset_views[r_reset_index].rid,
                                         r_reset_views[r_reset_index].rresp})
          r_reset_views[r_reset_index].changes++;
        r_reset_views[r_reset_index].last = cycle;
      end
    end
  end
end

task automatic test_reset_r_channel();
  r_reset_view_t   power_up;
  r_reset_view_t   warm;
  logic [AXI_ID_W-1:0] other_id;
  logic [1:0]      other_resp;
  bit              error_reads;
  int unsigned     peer_seed;
  int unsigned     own_seed = 0;
  int              peer_status;

  r_reset_views.delete();
  r_reset_index = 0;
  r_reset_open = 0;
  r_reset_watch = 1;
  start();
  wait_cycles(200);
  if (r_reset_views.size() == 0) begin
    fail("no cycle out of reset was seen");
    return;
  end
  power_up = r_reset_views[0];

  // Every read returns an ID and a response that differ from the power-up view. The last beats
  // carry DECERR unless the power-up view already reads DECERR. RREADY is low in most cycles,
  // so that every register of the R path holds a beat at some time.
  other_id = ~power_up.rid;
  error_reads = power_up.rresp != RESP_DECERR;
  other_resp = error_reads ? RESP_DECERR : RESP_OKAY;
  u_axi.r_ready_pct = 30;
  for (int unsigned n = 0; n < R_RESET_READS; n++)
    read_line(other_id, make_line(n % 2, n % BANKS_PER_RANK, 900 + n / BANKS_PER_RANK, n % 128));
  wait_quiet();
  if (error_reads)
    for (int unsigned n = 0; n < R_RESET_ERROR_READS; n++)
      u_axi.read(other_id, 40'h08_0000_0000 + 40'(n) * 40'h40);
  wait_quiet();
  u_axi.r_ready_pct = 100;
  if (error_reads) reg_write(REG_INT_STATUS, INT_ALL);
  wait_cycles(20);

  // Controller reset with the DRAM kept, then recovery with the buses idle
  start();
  wait_cycles(200);
  r_reset_watch = 0;
  if (r_reset_views.size() < 2) begin
    fail("no cycle out of the second reset was seen");
    return;
  end
  warm = r_reset_views[1];

  $display("RESULT reset_r_channel: after power-up RID 0x%02h RRESP %0d in cycles %0d to %0d (%0d changes), after a reset that followed RID 0x%02h RRESP %0d beats RID 0x%02h RRESP %0d in cycles %0d to %0d (%0d changes)",
           power_up.rid, power_up.rresp, power_up.first, power_up.last, power_up.changes,
           other_id, other_resp, warm.rid, warm.rresp, warm.first, warm.last, warm.changes);

  // The peer's shell is a child of this process, so its parent is this testbench
  peer_seed = 7919 * (seed + 1);
  void'($value$plusargs("verilator+seed+%d", own_seed));
  if (peer_seed == own_seed) peer_seed++;
  peer_status = $system($sformatf(
      "\"/proc/$PPID/exe\" +TEST=r_channel_reset_peer +SEED=%0d +R_RESET_EXPECT=%0d +verilator+rand+reset+2 +verilator+seed+%0d",
      seed, {power_up.rid, power_up.rresp}, peer_seed));
  $display("RESULT reset_r_channel: a run from initial state %0d, handed RID 0x%02h RRESP %0d, ended with status %0d",
           peer_seed, power_up.rid, power_up.rresp, peer_status);

  if (power_up.changes != 0 || warm.changes != 0)
    fail($sformatf("RID or RRESP changed with RVALID low before the first read (%0d and %0d changes)",
                   power_up.changes, warm.changes));
  else if (warm.rid != power_up.rid || warm.rresp != power_up.rresp)
    fail($sformatf("RID 0x%02h RRESP %0d after power-up, but RID 0x%02h RRESP %0d after a reset that followed beats of RID 0x%02h RRESP %0d, so reset does not set them",
                   power_up.rid, power_up.rresp, warm.rid, warm.rresp, other_id, other_resp));
  else if (peer_status != 0)
    fail($sformatf("a run from initial state %0d does not see RID 0x%02h RRESP %0d after reset (status %0d)",
                   peer_seed, power_up.rid, power_up.rresp, peer_status));
endtask

// The second copy: the power-up view only, against the values handed over
task automatic test_r_channel_reset_peer();
  int unsigned expected;
  r_reset_views.delete();
  r_reset_index = 0;
  r_reset_open = 0;
  r_reset_watch = 1;
  start();
  wait_cycles(200);
  r_reset_watch = 0;
  if (!$value$plusargs("R_RESET_EXPECT=%d", expected)) fail("no +R_RESET_EXPECT");
  else if (r_reset_views.size() == 0) fail("no cycle out of reset was seen");
  else begin
    $display("RESULT r_channel_reset_peer: after power-up RID 0x%02h RRESP %0d (%0d changes), expected RID 0x%02h RRESP %0d",
             r_reset_views[0].rid, r_reset_views[0].rresp, r_reset_views[0].changes,
             expected >> 2, expected & 3);
    if ({r_reset_views[0].rid, r_reset_views[0].rresp} != 10'(expected) ||
        r_reset_views[0].changes != 0)
      fail("RID or RRESP after reset differ from the other run");
  end
endtask
