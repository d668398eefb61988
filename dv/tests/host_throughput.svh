// Burst queues, probe throughput and unloaded latency

// The specification's read-burst limit per requester and the reset ROB_CAP
localparam int unsigned BURSTS_PER_REQ_SPEC = 16;
localparam int unsigned ROB_CAP_RESET = 16;

// A streamer at the outstanding-burst limit must never hold ARREADY against the probes
localparam int unsigned PROBE_AR_WAIT_LIMIT = 2;

task automatic test_streamer_probe_arready();
  mix_t mix = '{
      cycles: 12000,
      requesters: 7,
      streamer: 1,
      issue_pct: 20,
      outstanding: 8,
      stream_bursts: BURSTS_PER_REQ_SPEC
  };
  real mixed[REQUESTERS];
  real rate;
  longint unsigned probe_wait = 0;

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  u_sb.clear_ar_waits();
  latency_mix(mix, mixed, rate);
  for (int r = 1; r < REQUESTERS; r++) if (u_sb.ar_wait_max[r] > probe_wait) probe_wait = u_sb.ar_wait_max[r];
  $display(
      "RESULT streamer_probe_arready: longest probe ARREADY wait %0d cycles (limit %0d), streamer %0d cycles, %0.2f lines per cycle",
      probe_wait, PROBE_AR_WAIT_LIMIT, u_sb.ar_wait_max[0], rate);
  if (rate == 0.0) fail("the streamer made no progress");
  if (probe_wait > PROBE_AR_WAIT_LIMIT)
    fail($sformatf(
         "a probe waited %0d cycles for ARREADY with the streamer at %0d bursts outstanding",
         probe_wait,
         BURSTS_PER_REQ_SPEC
         ));
endtask

// Requesters that each keep a share of single-line probes outstanding
task automatic probe_load(int unsigned requesters, int unsigned per_requester, int unsigned warmup,
                          int unsigned window, output real lines_per_cycle);
  int unsigned     issued[REQUESTERS];
  int unsigned     done_start[REQUESTERS];
  int unsigned     beats_at_start = 0;
  longint unsigned begin_cycle = cycle;
  for (int r = 0; r < REQUESTERS; r++) begin
    issued[r] = 0;
    done_start[r] = model.r_beats_by_req[r];
  end

  while (cycle - begin_cycle < warmup + window) begin
    if (cycle - begin_cycle == warmup) beats_at_start = model.r_beats;
    for (int unsigned r = 0; r < requesters; r++) begin
      if (issued[r] - (model.r_beats_by_req[r] - done_start[r]) < per_requester &&
          u_axi.ar_backlog() < 2 * requesters) begin
        read_line(8'(r) | 8'(rand_below(8) << 3), line_t'(rand32()));
        issued[r]++;
      end
    end
    @(posedge clk);
    #1;
  end
  lines_per_cycle = real'(model.r_beats - beats_at_start) / real'(window);
  wait_quiet(100_000);
endtask

task automatic test_probe_requesters();
  real four;
  real eight;
  real bound;

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  bound = activation_bound(timing_active);
  probe_load(4, ROB_CAP_RESET, 1500, 8000, four);
  probe_load(8, ROB_CAP_RESET, 1500, 8000, eight);
  $display("RESULT probe_requesters: 4 requesters %0.3f lines per cycle (%0.1f%% of the activation bound)",
           four, 100.0 * four / bound);
  $display("RESULT probe_requesters: 8 requesters %0.3f lines per cycle (%0.1f%% of the activation bound)",
           eight, 100.0 * eight / bound);
  if (eight == 0.0) fail("no probe completed with eight requesters");
  else if (four < 0.9 * eight)
    fail($sformatf(
         "four probe requesters reach %0.1f%% of the throughput of eight, expected at least 90%%",
         100.0 * four / eight
         ));
endtask

// One read at a time to a closed bank, from ARVALID to RVALID with RREADY held high
task automatic test_unloaded_read_latency();
  int unsigned     reads = 64;
  longint unsigned sum_before;
  int unsigned     count_before;
  longint unsigned low = '1;
  longint unsigned high = 0;
  real             mean;

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  u_axi.r_ready_pct = 100;
  sum_before = model.lat_sum[2];
  count_before = model.lat_count[2];
  for (int unsigned n = 0; n < reads; n++) begin
    longint unsigned sum = model.lat_sum[2];
    longint unsigned latency;
    read_line(8'h02, make_line(n % 2, rand_below(BANKS_PER_RANK), rand_below(65536), rand_below(128)));
    wait_quiet();
    latency = model.lat_sum[2] - sum;
    if (latency < low) low = latency;
    if (latency > high) high = latency;
    wait_cycles(40 + rand_below(40));
  end
  mean = real'(model.lat_sum[2] - sum_before) / real'(model.lat_count[2] - count_before);
  $display(
      "RESULT unloaded_read_latency: mean %0.1f cycles, min %0d, max %0d over %0d reads (plan about 33 cycles, RD_LATENCY %0d)",
      mean, low, high, reads, rd_latency);
  if (model.lat_count[2] - count_before != reads)
    fail($sformatf("%0d of %0d reads completed", model.lat_count[2] - count_before, reads));
endtask
