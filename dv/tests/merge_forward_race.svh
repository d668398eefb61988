// Reads that make their forward decision as their slot's uncorrectable merge result lands

typedef struct {
  logic [7:0] id;
  data_t      data;
  logic [1:0] resp;
} race_beat_t;

bit         race_capture = 0;
race_beat_t race_beats[$];
int unsigned race_hits = 0;

always @(posedge clk)
  if (race_capture && s_axi_rvalid && s_axi_rready)
    race_beats.push_back('{s_axi_rid, s_axi_rdata, s_axi_rresp});

// A read in the split stage that meets the slot whose poisoned merge result lands in that cycle
always @(posedge clk)
  if (rst_n && race_capture &&
      ((u_dut.u_host.u_wq.s1_match & u_dut.u_host.u_wq.src_poison) != '0))
    race_hits++;

// A partial write to an uncorrectable line takes a slot and sends its merge read, which issues
// in cycle m and returns in cycle k = m + RD_LATENCY. Its line takes the correction path and
// lands in cycle k + 8, where the slot is marked for drop. One-line reads of the line, one ARID
// each, arrive one a cycle around that cycle, so one of them makes its forward decision in the
// landing cycle whatever the AR-to-split latency. Every read must come back once, with SLVERR
// and data 0, and the write with BRESP SLVERR. The line pattern is that of the defect: one
// symbol in device 2 of beat 4 and one in device 8 of beat 5.
task automatic test_merge_forward_race();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned READS = 24;
  line_t           lines[$];
  longint unsigned w_at;
  longint unsigned merge_rd;
  int unsigned     slverr_before;
  int unsigned     bad = 0;

  watchdog_limit = 200_000;
  start();
  for (int unsigned i = 0; i < ROUNDS; i++) begin
    lines.push_back(make_line(i % 2, 6 + 5 * i, 4200 + 13 * i, 20 + 9 * i));
    write_line(8'h01, lines[i], random_data());
  end
  wait_host_idle();
  foreach (lines[i]) begin
    dram_loc_t loc = line_to_loc(lines[i]);
    raw_t      flip = '0;
    flip[raw_bit(4, 2)+:8] = 8'h5a;
    flip[raw_bit(5, 8)+:8] = 8'hc3;
    u_dram.corrupt_symbols(loc.rank, loc.bank, loc.row, loc.col, flip);
    model.set_fault(lines[i], FAULT_UNCORRECTABLE);
  end

  race_beats.delete();
  race_capture = 1;
  slverr_before = model.bresp_count[RESP_SLVERR];
  foreach (lines[i]) begin
    write_line(8'h10 + 8'(i), lines[i], random_data(), 64'h0000_0000_0000_00FF);
    wait_w_handshake(w_at);
    do begin
      @(posedge clk);
      merge_rd = u_mon.first_rd_after(lines[i], w_at);
    end while (merge_rd == 0 && cycle - w_at < 2_000);
    if (merge_rd == 0) fail($sformatf("line 0x%07h: no merge read", lines[i]));
    while (cycle < merge_rd + rd_latency - 4) @(posedge clk);
    for (int unsigned n = 0; n < READS; n++) begin
      read_line(8'h40 + 8'(n), lines[i]);
      @(posedge clk);
    end
    wait_quiet();
  end
  race_capture = 0;

  foreach (race_beats[k]) begin
    if (race_beats[k].id < 8'h40) continue;
    if (race_beats[k].resp != RESP_SLVERR || race_beats[k].data != '0) bad++;
  end
  $display("RESULT merge_forward_race: %0d rounds, %0d reads in the landing cycle, %0d R beats, %0d not SLVERR with data 0",
           ROUNDS, race_hits, race_beats.size(), bad);
  if (race_hits == 0) fail("no read made its forward decision in a landing cycle, stimulus missed");
  if (race_beats.size() != ROUNDS * READS)
    fail($sformatf("%0d R beats for %0d reads", race_beats.size(), ROUNDS * READS));
  if (bad != 0) fail($sformatf("%0d reads of an uncorrectable line not answered SLVERR with data 0", bad));
  if (model.bresp_count[RESP_SLVERR] - slverr_before != ROUNDS)
    fail($sformatf("%0d SLVERR B responses for %0d dropped writes",
                   model.bresp_count[RESP_SLVERR] - slverr_before, ROUNDS));
  wait_host_idle();
  check_backdoor();
endtask
