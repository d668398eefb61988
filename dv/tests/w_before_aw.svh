// W beats ahead of their AW, with WRAP bursts of every length at unaligned starts
task automatic wrap_regions(ref line_t bases[$], ref logic [7:0] lens[$]);
  logic [7:0] wrap_lens[4] = '{8'd1, 8'd3, 8'd7, 8'd15};
  bases.delete();
  lens.delete();
  for (int unsigned i = 0; i < 24; i++) begin
    logic [7:0] len = wrap_lens[i%4];
    line_t base = line_t'(rand32()) & ~line_t'(len);
    bases.push_back(base);
    lens.push_back(len);
  end
endtask

// A start inside the wrap region that is not its first line
function automatic logic [AXI_ADDR_W-1:0] wrap_start(line_t base, logic [7:0] len);
  return line_addr(base + line_t'(1 + rand_below(len)));
endfunction

task automatic test_w_before_aw();
  line_t       bases[$];
  logic  [7:0] lens [$];

  watchdog_limit = 300_000;
  start();
  wrap_regions(bases, lens);
  u_axi.w_early = 1;
  u_axi.aw_hold_max = 8;

  // WRAP and INCR writes, some partial, each W burst presented before its AW
  foreach (bases[i]) begin
    data_t data_list[$];
    strb_t strb_list[$];
    for (int unsigned n = 0; n <= lens[i]; n++) begin
      data_list.push_back(random_data());
      strb_list.push_back(rand_pct(25) ? random_strb() : STRB_FULL);
    end
    throttle(4);
    if (i % 3 == 2)
      u_axi.write(8'(i % 8), line_addr(bases[i]), lens[i], BURST_INCR, data_list, strb_list);
    else
      u_axi.write(8'(i % 8), wrap_start(bases[i], lens[i]), lens[i], BURST_WRAP, data_list,
                  strb_list);
  end
  wait_quiet();

  // WRAP reads from other unaligned starts, then INCR reads of every region
  foreach (bases[i]) begin
    throttle(4);
    u_axi.read(8'h40 + 8'(i % 8), wrap_start(bases[i], lens[i]), lens[i], BURST_WRAP);
  end
  foreach (bases[i]) begin
    throttle(4);
    u_axi.read(8'h50 + 8'(i % 4), line_addr(bases[i]), lens[i], BURST_INCR);
  end
  wait_quiet();

  // A second round with reads and writes interleaved, so W beats wait behind AR traffic
  foreach (bases[i]) begin
    data_t data_list[$];
    strb_t strb_list[$];
    for (int unsigned n = 0; n <= lens[i]; n++) begin
      data_list.push_back(random_data());
      strb_list.push_back(STRB_FULL);
    end
    throttle(4);
    u_axi.write(8'h60 + 8'(i % 8), wrap_start(bases[i], lens[i]), lens[i], BURST_WRAP, data_list,
                strb_list);
    u_axi.read(8'h70 + 8'(i % 8), wrap_start(bases[(i+1)%bases.size()], lens[(i+1)%bases.size()]),
               lens[(i+1)%bases.size()], BURST_WRAP);
  end
  wait_quiet();
  foreach (bases[i]) u_axi.read(8'h7F, line_addr(bases[i]), lens[i], BURST_INCR);
  u_axi.w_early = 0;
  u_axi.aw_hold_max = 0;
  wait_host_idle();

  $display(
      "RESULT w_before_aw: WVALID ahead of its AW in %0d cycles, %0d W beats accepted before their AW",
      u_sb.w_before_aw_cycles, model.early_beats);
  if (u_sb.w_before_aw_cycles == 0) fail("no W beat was presented before its AW");
  check_backdoor();
endtask
