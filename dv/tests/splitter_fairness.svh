// A streamer with 4 KB bursts must not take reorder-buffer slots past its cap
task automatic test_splitter_fairness();
  mix_t mix = '{
      cycles: 4000,
      requesters: 7,
      streamer: 0,
      issue_pct: 4,
      outstanding: 4,
      stream_bursts: 3
  };
  real alone[REQUESTERS];
  real mixed[REQUESTERS];
  real rate;
  logic [31:0] host_cfg;
  int unsigned cap = 8;

  watchdog_limit = 200_000;
  start(0);
  reg_read(REG_HOST_CFG, host_cfg);
  host_cfg[HOST_CFG_ROB_CAP+:7] = 7'(cap);
  reg_write(REG_HOST_CFG, host_cfg);
  init_phy();

  latency_mix(mix, alone, rate);
  mix.streamer = 1;
  mix.cycles = 10000;
  stream_inflight_max = 0;
  latency_mix(mix, mixed, rate);

  $display(
      "splitter_fairness: streamer held at most %0d lines between RD and R (cap %0d), %0.2f lines per cycle",
      stream_inflight_max, cap, rate);
  if (stream_inflight_max > cap)
    fail($sformatf("the streamer had %0d lines in flight with ROB_CAP %0d", stream_inflight_max, cap
         ));
  if (rate == 0.0) fail("the streamer made no progress");
  for (int r = 1; r < REQUESTERS; r++) begin
    if (alone[r] == 0.0 || mixed[r] == 0.0) fail($sformatf("requester %0d completed no read", r));
    if (mixed[r] > 2.0 * alone[r])
      fail(
          $sformatf(
          "requester %0d waits %0.1f cycles with the streamer, %0.1f without", r, mixed[r], alone[r]
          ));
  end
endtask
