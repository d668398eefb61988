// Sampler draws predicted from the seeds and checked against the DRFMs at the PHY

localparam logic [31:0] DRAW_TAPS_A = 32'h0040_0007;
localparam logic [31:0] DRAW_TAPS_B = 32'h04C1_1DB7;
localparam int unsigned DRAW_STEPS_PER_CYCLE = 16;
localparam int unsigned DRAW_QUIET_CYCLES = 800;

typedef struct {
  longint unsigned cycle;
  bit              drfm;
  int unsigned     rank;
  int unsigned     bank;
  int unsigned     row;
} draw_event_t;

bit              draw_watch = 0;
draw_event_t     draw_events[$];
logic [31:0]     draw_seed_a;
logic [31:0]     draw_seed_b;
longint unsigned draw_seed_a_cycle = 0;
longint unsigned draw_seed_b_cycle = 0;

// A seed write is taken in the last cycle of its access phase, and the LFSR holds the seed two
// cycles later. Row commands go in slot 0 only.
always @(posedge clk) begin
  if (rst_n && psel && penable && pready && pwrite && !pslverr) begin
    if (paddr == REG_SEED_A) begin
      draw_seed_a = pwdata;
      draw_seed_a_cycle = cycle + 2;
    end
    if (paddr == REG_SEED_B) begin
      draw_seed_b = pwdata;
      draw_seed_b_cycle = cycle + 2;
    end
  end
  if (rst_n && draw_watch && phy_cmd0_valid &&
      (phy_cmd0_cmd == CMD_ACT || phy_cmd0_cmd == CMD_DRFM))
    draw_events.push_back('{cycle, phy_cmd0_cmd == CMD_DRFM, 32'(phy_cmd0_rank),
                            32'(phy_cmd0_bank), 32'(phy_cmd0_row)});
end

function automatic logic [31:0] draw_step(logic [31:0] state, logic [31:0] taps);
  return {^(state & taps), state[31:1]};
endfunction

function automatic logic [31:0] draw_advance(logic [31:0] state, logic [31:0] taps,
                                             longint unsigned cycles);
  for (longint unsigned c = 0; c < cycles; c++)
    for (int unsigned s = 0; s < DRAW_STEPS_PER_CYCLE; s++) state = draw_step(state, taps);
  return state;
endfunction

// Wait until no DRFM has issued for a while, so that every post of the traffic before is paid
task automatic draw_drfm_quiet();
  int unsigned seen;
  do begin
    seen = u_dram.cnt_drfm;
    wait_cycles(DRAW_QUIET_CYCLES);
  end while (u_dram.cnt_drfm != seen);
endtask

// One run at one PROB. Random single-line reads give one ACT each over both ranks. The table
// cannot post at the highest POST_LEVEL and a cold start leaves the guard off, so a DRFM at the
// PHY follows exactly the ACTs that the sampler took, each before the next ACT of its bank.
task automatic draw_run(int unsigned prob, int unsigned reads, int unsigned least_sampled);
  logic        [31:0] state_a;
  logic        [31:0] state_b;
  longint unsigned    at;
  longint unsigned    watch_from;
  int                 pending_row      [int unsigned];
  logic        [15:0] pending_draw     [int unsigned];
  logic        [15:0] last_draw        [int unsigned];
  int unsigned        acts = 0;
  int unsigned        sampled = 0;
  int unsigned        drfms = 0;
  int unsigned        after_sampled = 0;
  int unsigned        after_sampled_taken = 0;
  longint unsigned    last_sampled_cycle = 0;
  bit                 any_sampled = 0;
  string              what = $sformatf("PROB 0x%04h", prob);

  wait_host_idle();
  draw_drfm_quiet();
  reg_write_taken(REG_SAMPLER_PROB, prob, "SAMPLER_PROB");
  reg_write_taken(REG_SEED_A, (rand32() | 32'h1), "SEED_A");
  reg_write_taken(REG_SEED_B, (rand32() | 32'h100), "SEED_B");
  wait_cycles(4);
  watch_from = cycle;
  draw_events.delete();
  draw_watch = 1;

  for (int unsigned i = 0; i < reads; i++) begin
    throttle(8);
    read_line(8'(rand_below(64)), line_t'(rand32()));
  end
  wait_host_idle();
  draw_drfm_quiet();
  draw_watch = 0;

  // Both LFSRs from their seed cycles to the first watched cycle, then cycle by cycle
  if (draw_seed_a_cycle >= watch_from || draw_seed_b_cycle >= watch_from) begin
    fail($sformatf("sampler_draw %s: seeds held from cycles %0d and %0d, after the watch at %0d",
                   what, draw_seed_a_cycle, draw_seed_b_cycle, watch_from));
    return;
  end
  state_a = draw_advance(draw_seed_a, DRAW_TAPS_A, watch_from - draw_seed_a_cycle);
  state_b = draw_advance(draw_seed_b, DRAW_TAPS_B, watch_from - draw_seed_b_cycle);
  at = watch_from;

  foreach (draw_events[i]) begin
    draw_event_t e = draw_events[i];
    int unsigned key = e.rank * BANKS_PER_RANK + e.bank;
    state_a = draw_advance(state_a, DRAW_TAPS_A, e.cycle - at);
    state_b = draw_advance(state_b, DRAW_TAPS_B, e.cycle - at);
    at = e.cycle;
    if (!e.drfm) begin
      logic [15:0] draw = state_a[15:0] ^ state_b[15:0];
      bit taken = draw < 16'(prob);
      acts++;
      if (pending_row.exists(key)) begin
        fail($sformatf(
             "sampler_draw %s: ACT r%0d b%0d row 0x%04h in cycle %0d while the DRFM of row 0x%04h (draw 0x%04h) is pending",
             what, e.rank, e.bank, e.row, e.cycle, pending_row[key], pending_draw[key]));
        return;
      end
      if (any_sampled && e.cycle - last_sampled_cycle <= 8) begin
        after_sampled++;
        if (taken) after_sampled_taken++;
      end
      last_draw[key] = draw;
      if (taken) begin
        pending_row[key] = e.row;
        pending_draw[key] = draw;
        sampled++;
        any_sampled = 1;
        last_sampled_cycle = e.cycle;
      end
    end else begin
      drfms++;
      if (!pending_row.exists(key)) begin
        fail($sformatf(
             "sampler_draw %s: DRFM r%0d b%0d row 0x%04h in cycle %0d, but the last ACT of the bank drew 0x%04h, not below PROB",
             what, e.rank, e.bank, e.row, e.cycle, last_draw.exists(key) ? last_draw[key] : 16'hFFFF));
        return;
      end
      if (pending_row[key] != int'(e.row)) begin
        fail($sformatf("sampler_draw %s: DRFM r%0d b%0d in cycle %0d of row 0x%04h, expected row 0x%04h",
                       what, e.rank, e.bank, e.cycle, e.row, pending_row[key]));
        return;
      end
      pending_row.delete(key);
      pending_draw.delete(key);
    end
  end

  foreach (pending_row[key]) begin
    fail($sformatf(
         "sampler_draw %s: the ACT of r%0d b%0d row 0x%04h drew 0x%04h, below PROB, and no DRFM followed",
         what, key / BANKS_PER_RANK, key % BANKS_PER_RANK, pending_row[key], pending_draw[key]));
    return;
  end

  $display(
      "RESULT %s %s: %0d ACT, %0d sampled as predicted, %0d DRFM, %0d ACT within 8 cycles after a sampled one (%0d sampled)",
      test_name, what, acts, sampled, drfms, after_sampled, after_sampled_taken);
  if (acts < reads * 3 / 4)
    fail($sformatf("sampler_draw %s: only %0d ACT for %0d reads, so the traffic missed its purpose",
                   what, acts, reads));
  else if (sampled < least_sampled)
    fail($sformatf("sampler_draw %s: only %0d sampled ACT, fewer than %0d, so the traffic missed its purpose",
                   what, sampled, least_sampled));
endtask

task automatic test_sampler_draw_fresh();
  watchdog_limit = 600_000;
  start();
  reg_write(HAMMER_REG_POST_LEVEL, HAMMER_POST_LEVEL_MAX);
  draw_run(32'h0100, 3000, 4);
  draw_run(32'h8000, 600, 100);
endtask
