// Unloaded read latency against the stage-by-stage budget

// Stage budget of a read to a closed bank at RD_LATENCY 16, from ARVALID to RVALID, as the
// read latency table of the interface specification gives it
localparam int unsigned READ_BUDGET = 36;
localparam int unsigned BUDGET_READS = 500;

// Maintenance of each rank, to set apart the reads that met a refresh, RFM or DRFM
longint unsigned maint_busy_until [RANKS];
bit              budget_watch = 0;

always @(posedge clk) begin
  longint unsigned busy;
  if (rst_n && budget_watch && phy_cmd0_valid) begin
    case (phy_cmd0_cmd)
      CMD_REFAB: busy = cycles_of(timing_active.rfc);
      CMD_REFSB: busy = cycles_of(timing_active.rfcsb);
      CMD_RFM: busy = cycles_of(timing_active.rfm);
      CMD_DRFM: busy = cycles_of(timing_active.drfm);
      default: busy = 0;
    endcase
    if (busy != 0 && cycle + busy > maint_busy_until[phy_cmd0_rank])
      maint_busy_until[phy_cmd0_rank] = cycle + busy;
  end
end

// One read at a time to a random closed bank, RREADY held high
task automatic test_unloaded_read_budget();
  longint unsigned latencies [$];
  longint unsigned sorted [$];
  longint unsigned clear_sum = 0;
  longint unsigned clear_min = '1;
  longint unsigned clear_max = 0;
  int unsigned     clear_over = 0;
  longint unsigned total = 0;
  int unsigned     clear_count = 0;
  real             mean;
  real             clear_mean;
  longint unsigned p99;

  watchdog_limit = 200_000;
  start();
  wait_recovered();
  wait_rfm_quiet();
  u_axi.r_ready_pct = 100;
  foreach (maint_busy_until[r]) maint_busy_until[r] = 0;
  budget_watch = 1;

  for (int unsigned n = 0; n < BUDGET_READS; n++) begin
    longint unsigned sum = model.lat_sum[2];
    longint unsigned issued_at = cycle;
    longint unsigned latency;
    int unsigned     rank = n % RANKS;
    read_line(8'h02, make_line(rank, rand_below(BANKS_PER_RANK), rand_below(65536),
                               rand_below(128)));
    wait_quiet();
    latency = model.lat_sum[2] - sum;
    latencies.push_back(latency);
    total += latency;

    // A read met maintenance if its rank was busy at any time from its request to its data
    if (maint_busy_until[rank] < issued_at) begin
      clear_sum += latency;
      clear_count++;
      if (latency < clear_min) clear_min = latency;
      if (latency > clear_max) clear_max = latency;
      if (latency > READ_BUDGET) clear_over++;
    end
    wait_cycles(40 + rand_below(40));
  end
  budget_watch = 0;

  sorted = latencies;
  sorted.sort();
  p99 = sorted[(sorted.size() * 99 + 99) / 100 - 1];
  mean = real'(total) / real'(latencies.size());
  clear_mean = (clear_count == 0) ? 0.0 : real'(clear_sum) / real'(clear_count);
  $display("RESULT unloaded_read_budget: mean %0.1f cycles, 99th percentile %0d, min %0d, max %0d over %0d reads from ARVALID (RD_LATENCY %0d)",
           mean, p99, sorted[0], sorted[sorted.size()-1], latencies.size(), rd_latency);
  $display("RESULT unloaded_read_budget: mean %0.1f cycles over the %0d reads that met no refresh, RFM or DRFM of their rank, min %0d, max %0d, %0d above the budget of %0d",
           clear_mean, clear_count, clear_min, clear_max, clear_over, READ_BUDGET);
  if (clear_count < BUDGET_READS / 2)
    fail($sformatf("only %0d of %0d reads met no maintenance", clear_count, BUDGET_READS));
  else if (clear_mean > real'(READ_BUDGET))
    fail($sformatf("mean unloaded read latency %0.1f cycles away from maintenance, budget %0d",
                   clear_mean, READ_BUDGET));
endtask
