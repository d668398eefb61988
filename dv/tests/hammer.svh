// Row hammer by a hostile requester under other traffic, judged by the DRAM model's oracle

localparam logic [7:0] HOSTILE_ID = 8'h07;

// The hostile requester (requester 7) keeps up to 24 reads of its aggressor rows in flight, in
// turn, while requesters 0 to 6 send random traffic over the whole space. The weakest victim
// gets victim_acts_per_round ACTs per round of the aggressors.
task automatic hammer_run(string name, line_t aggressors[$], int unsigned threshold,
                          int unsigned cycles, int unsigned victim_acts_per_round);
  traffic_t           traffic = default_traffic();
  bit                 stop = 0;
  int unsigned        hostile_reads = 0;
  int unsigned        reg_rfm;
  int unsigned        reg_drfm;
  int unsigned        unmitigated;
  logic        [31:0] drfm_cfg;

  // Threshold only, FRT_WINDOW keeps its reset value
  reg_read(REG_DRFM_CFG, drfm_cfg);
  drfm_cfg[11:0] = 12'(threshold);
  reg_write(REG_DRFM_CFG, drfm_cfg);
  reg_expect(REG_DRFM_CFG, drfm_cfg, 32'hFFFF_0FFF, "DRFM_CFG with the hammer threshold");
  u_dram.set_hammer_threshold(threshold);
  reg_write(REG_CNT_CLEAR, 32'h0);
  traffic.hot_pct = 0;
  traffic.backlog = 4;
  traffic.ids = 6;

  fork
    begin
      while (!stop) begin
        if (model.outstanding_reads_of(7) < 24 && u_axi.ar_backlog() < 12) begin
          read_line(HOSTILE_ID, aggressors[hostile_reads%aggressors.size()]);
          hostile_reads++;
        end else begin
          @(posedge clk);
        end
      end
    end
    begin
      while (!stop) begin
        throttle(traffic.backlog);
        if (!stop) random_request(traffic);
        wait_cycles(rand_below(6));
      end
    end
    begin
      wait_cycles(cycles);
      stop = 1;
    end
  join
  wait_quiet(100_000);
  wait_cycles(100);

  reg_field(REG_CNT_RFM, 0, 16, reg_rfm);
  reg_field(REG_CNT_DRFM, 0, 16, reg_drfm);
  unmitigated = hostile_reads * victim_acts_per_round / aggressors.size();
  $display("%s: one hostile read per %0d cycles", name,
           cycles / ((hostile_reads == 0) ? 1 : hostile_reads));
  $display(
      "RESULT %s: max victim count %0d, DRFM threshold %0d, %0d steps over it, %0d RFM, %0d DRFM, %0d ACT, %0d hostile reads over %0d rows (%0d per victim unmitigated)",
      name, u_dram.max_victim_count, threshold, u_dram.victims_over_threshold, u_dram.cnt_rfm,
      u_dram.cnt_drfm, u_dram.cnt_act, hostile_reads, aggressors.size(), unmitigated);

  // The pattern must be long enough that an unprotected victim would pass the threshold
  if (unmitigated <= threshold)
    fail($sformatf(
         "only %0d hostile ACTs per victim, too few to test a threshold of %0d",
         unmitigated,
         threshold
         ));
  if (u_dram.victims_over_threshold != 0)
    fail($sformatf(
         "%0d victim counts passed the DRFM threshold %0d", u_dram.victims_over_threshold, threshold
         ));
  if (u_dram.max_victim_count >= threshold)
    fail($sformatf(
         "max victim count %0d is not below the DRFM threshold %0d",
         u_dram.max_victim_count,
         threshold
         ));
  if (reg_rfm != (u_dram.cnt_rfm & 32'hFFFF) || reg_drfm != (u_dram.cnt_drfm & 32'hFFFF))
    fail($sformatf(
         "CNT_RFM %0d and CNT_DRFM %0d, the DRAM model saw %0d and %0d",
         reg_rfm,
         reg_drfm,
         u_dram.cnt_rfm,
         u_dram.cnt_drfm
         ));
endtask

// Rows r-1 and r+1 of one bank in turn. Row r gets every ACT and rows r-2 and r+2 half.
task automatic test_hammer_double_sided();
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned row = 16 + rand_below(65536 - 32);
  line_t       aggressors                        [$];

  watchdog_limit = 400_000;
  start();
  aggressors.push_back(make_line(rank, bank, row - 1, rand_below(128)));
  aggressors.push_back(make_line(rank, bank, row + 1, rand_below(128)));
  $display("hammer: rank %0d bank %0d rows 0x%04h and 0x%04h", rank, bank, row - 1, row + 1);
  hammer_run("hammer_double_sided", aggressors, 512, 120_000, 1);
  for (int unsigned victim = row - 2; victim <= row + 2; victim += 2)
    $display(
        "hammer: row 0x%04h victim count %0d at the end",
        victim,
        u_dram.victim_count(
            rank, bank, victim
        )
    );
endtask

// 8 to 16 rows two apart in one bank, in turn. Every inner victim gets two ACTs per round.
// The threshold is the lowest that DRFM_CFG accepts at the reset FRT_WINDOW of 64 intervals.
task automatic test_hammer_many_sided();
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned rows = 8 + rand_below(9);
  int unsigned base = 16 + rand_below(65536 - 64);
  line_t       aggressors                         [$];

  watchdog_limit = 400_000;
  start();
  for (int unsigned i = 0; i < rows; i++)
    aggressors.push_back(make_line(rank, bank, base + 2 * i, rand_below(128)));
  $display("hammer: rank %0d bank %0d, %0d rows from 0x%04h two apart", rank, bank, rows, base);
  hammer_run("hammer_many_sided", aggressors, 284, 200_000, 2);
endtask
