// Row hammer by a hostile requester under other traffic, judged by the DRAM model's oracle

localparam logic [7:0] HOSTILE_ID = 8'h07;
localparam int unsigned HOSTILE_REQUESTER = 7;

// Registers and fields that the bench package does not name yet
localparam logic [11:0] HAMMER_REG_HIT_LIMIT = 12'h04C;
localparam logic [11:0] HAMMER_REG_CNT_FRT_SAT = 12'h0C0;
localparam logic [11:0] HAMMER_REG_CNT_DRFM_MERGE = 12'h0C4;
localparam logic [11:0] HAMMER_REG_POST_LEVEL = 12'h0C8;
localparam int unsigned HAMMER_STATUS_FRT_SATURATED = 25;
localparam int unsigned HAMMER_POST_LEVEL_MAX = 32'hF_FFFF;

localparam int unsigned HAMMER_ROW_PERIOD_ALL_BANK = 8192;
localparam int unsigned HAMMER_ROW_PERIOD_SAME_BANK = 16384;
localparam int unsigned HAMMER_TABLE_ENTRIES = 16;
localparam int unsigned HAMMER_SHORT_REFI = 2000;
localparam int unsigned HAMMER_GATE_PERIOD = 16;

typedef struct {
  string       name;
  bit          low_limit;
  int unsigned low_value;
  bit          same_bank;
  bit          straddle;
  int unsigned spray_pct;
  int unsigned cycles;
  int unsigned victim_acts_per_round;
  bit          expect_posts;
} hammer_plan_t;

function automatic int unsigned hammer_row_period(bit same_bank);
  return same_bank ? HAMMER_ROW_PERIOD_SAME_BANK : HAMMER_ROW_PERIOD_ALL_BANK;
endfunction

function automatic int unsigned hammer_log2(int unsigned value);
  int unsigned result = 0;
  while ((32'd1 << (result + 1)) <= value) result++;
  return result;
endfunction

// Windows that one row period can touch across a reset, R / F + 2, with WINDOW_LOG2 taken as at
// most log2 R
function automatic int unsigned hammer_windows(bit same_bank, int unsigned window_log2);
  int unsigned period = hammer_row_period(same_bank);
  int unsigned log2_period = hammer_log2(period);
  int unsigned log2_window = (window_log2 > log2_period) ? log2_period : window_log2;
  return period / (32'd1 << log2_window) + 2;
endfunction

function automatic int unsigned hammer_post_level(int unsigned limit, bit same_bank,
                                                  int unsigned window_log2);
  return limit / (2 * hammer_windows(same_bank, window_log2));
endfunction

// Lowest victim limit without saturation, rounded up: 2 x (R / F + 2) x (W / 17 + 1), with W the
// ACTs a bank can take in a window. We count the window as F + POSTPONE + 1 refresh intervals,
// because postponed refreshes stretch it in time, and the refresh time is tRFCsb in same-bank
// mode, where a bank is out only for its own set's REFsb.
function automatic int unsigned hammer_unsaturated_limit(timing_t timing, bit same_bank,
                                                         int unsigned window_log2,
                                                         int unsigned postpone);
  int unsigned refresh_time = same_bank ? timing.rfcsb : timing.rfc;
  int unsigned acts = (int'(timing.refi) - int'(refresh_time)) / int'(timing.rc);
  int unsigned window = 32'd1 << window_log2;
  int unsigned window_acts = (window + postpone + 1) * acts;
  return 2 * hammer_windows(same_bank, window_log2) * (window_acts / (HAMMER_TABLE_ENTRIES + 1) + 2);
endfunction

function automatic int unsigned hammer_saturating(int unsigned count);
  return (count > 16'hFFFF) ? 16'hFFFF : count;
endfunction

// The hostile requester (requester 7) keeps up to 24 reads in flight, in turn over its aggressor
// rows and, at spray_pct, to random rows of the first aggressor's bank. Other requesters send
// random traffic over the whole space, lighter in the low-limit runs so that the hostile bank
// sees enough ACTs. In a straddle run the hostile requester reads only in the last two and first
// two refreshes of every HAMMER_GATE_PERIOD refreshes of its bank, so its bursts lie across the
// table windows, and tREFI is short in both of its runs.
//
// The low-limit runs take the window at R and a victim limit well below 512 (32 to 96), so that
// the spray rows drive the spillover to the post level within the run, and so that the attack
// still passes T unmitigated once saturation posts slow its bank down. Once STATUS shows the
// table saturated the spray stops, because from then on every ACT of the bank waits for a DRFM
// and a spray ACT only takes that time from the aggressors.
task automatic hammer_run(hammer_plan_t plan, line_t aggressors[$]);
  traffic_t           traffic = default_traffic();
  dram_loc_t          target = line_to_loc(aggressors[0]);
  bit                 stop = 0;
  bit                 saturated = 0;
  longint unsigned    saturated_cycle = 0;
  int unsigned        hostile_reads = 0;
  int unsigned        aggressor_reads = 0;
  int unsigned        window_log2;
  int unsigned        limit;
  int unsigned        post_level;
  int unsigned        reg_rfm;
  int unsigned        reg_drfm;
  int unsigned        reg_sat;
  int unsigned        unmitigated;
  int unsigned        rfm_base;
  int unsigned        drfm_base;
  int unsigned        rfm_count;
  int unsigned        drfm_count;
  logic        [31:0] status;
  logic        [31:0] int_status;
  logic               irq_seen;
  longint unsigned    run_start;

  watchdog_limit = plan.cycles + 200_000;
  start();
  if (plan.same_bank) set_refresh(1, 1, ref_postpone);

  // Victim limit, window and post level. The short tREFI takes the short maintenance times,
  // which keep it inside the commit limit, and the largest MAINT_HIT that the postponement
  // limit accepts there.
  if (plan.straddle || !plan.low_limit) begin
    timing_t timing = limit_short_timing(HAMMER_SHORT_REFI);
    limit_fit_hits(timing, ref_postpone, plan.same_bank, plan.name);
    commit_timing(timing);
  end
  if (plan.low_limit) begin
    limit = plan.low_value;
    window_log2 = hammer_log2(hammer_row_period(plan.same_bank));
  end else begin
    window_log2 = 4;
    limit = hammer_unsaturated_limit(timing_active, plan.same_bank, window_log2, ref_postpone);
  end
  post_level = hammer_post_level(limit, plan.same_bank, window_log2);
  reg_write(REG_DRFM_CFG, window_log2);
  reg_expect(REG_DRFM_CFG, window_log2, 32'hF, "DRFM_CFG.WINDOW_LOG2");
  reg_write(HAMMER_REG_POST_LEVEL, post_level);
  reg_expect(HAMMER_REG_POST_LEVEL, post_level, 32'hF_FFFF, "POST_LEVEL");
  u_dram.set_victim_limit(limit);
  // The RAA counters start at their highest count after reset, so each rank
  // issues its recovery RFMs first. The counters are cleared once those are
  // over, and the model's counts are taken from the clear.
  wait_recovered();
  wait_rfm_quiet();
  reg_write(REG_INT_STATUS, (32'h1 << IRQ_W) - 1);
  reg_write(REG_CNT_CLEAR, 32'h0);
  rfm_base  = u_dram.cnt_rfm;
  drfm_base = u_dram.cnt_drfm;
  $display("%s: T %0d, WINDOW_LOG2 %0d, POST_LEVEL %0d, R %0d, tREFI %0d nCK", plan.name, limit,
           window_log2, post_level, hammer_row_period(plan.same_bank), timing_active.refi);

  run_start = cycle;
  traffic.hot_pct = 0;
  traffic.backlog = plan.low_limit ? 2 : 4;
  traffic.ids = plan.low_limit ? 3 : 6;
  fork
    begin
      while (!stop) begin
        bit gate = 1;
        if (plan.straddle) begin
          int unsigned phase = u_dram.bank_refreshes(target.rank, target.bank) % HAMMER_GATE_PERIOD;
          gate = (phase >= HAMMER_GATE_PERIOD - 2) || (phase < 2);
        end
        if (gate && model.outstanding_reads_of(HOSTILE_REQUESTER) < 24 && u_axi.ar_backlog() < 12)
        begin
          if (plan.spray_pct != 0 && !saturated && rand_pct(plan.spray_pct)) begin
            read_line(HOSTILE_ID, make_line(target.rank, target.bank, rand_below(65536),
                                            rand_below(128)));
          end else begin
            read_line(HOSTILE_ID, aggressors[aggressor_reads%aggressors.size()]);
            aggressor_reads++;
          end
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
      while (!stop && plan.low_limit && !saturated) begin
        wait_cycles(256);
        reg_read(REG_STATUS, status);
        saturated = status[HAMMER_STATUS_FRT_SATURATED];
        saturated_cycle = cycle;
      end
    end
    begin
      wait_cycles(plan.cycles);
      stop = 1;
    end
  join
  wait_quiet(100_000);
  wait_cycles(100);

  reg_field(REG_CNT_RFM, 0, 16, reg_rfm);
  reg_field(REG_CNT_DRFM, 0, 16, reg_drfm);
  reg_field(HAMMER_REG_CNT_FRT_SAT, 0, 16, reg_sat);
  reg_read(REG_STATUS, status);
  reg_read(REG_INT_STATUS, int_status);
  irq_seen = irq;
  rfm_count = u_dram.cnt_rfm - rfm_base;
  drfm_count = u_dram.cnt_drfm - drfm_base;
  unmitigated = aggressor_reads * plan.victim_acts_per_round / aggressors.size();
  $display(
      "RESULT %s: max victim count %0d against T %0d (%0d steps over it), POST_LEVEL %0d, WINDOW_LOG2 %0d, R %0d, tREFI %0d nCK, %0d DRFM, %0d RFM, %0d saturation posts, %0d ACT, %0d hostile reads, %0d to %0d aggressors (%0d per victim unmitigated), saturation seen %0d cycles into the run",
      plan.name, u_dram.max_victim_count, limit, u_dram.victims_over_limit, post_level,
      window_log2, hammer_row_period(plan.same_bank), timing_active.refi, drfm_count,
      rfm_count, reg_sat, u_dram.cnt_act, hostile_reads, aggressor_reads,
      aggressors.size(), unmitigated, saturated ? saturated_cycle - run_start : 0);

  // At the low limit an unprotected victim must pass T within the run. At the unsaturated
  // figure no top-level run of tens of seconds can get there, so there only the bound is judged.
  if (plan.low_limit && unmitigated <= limit)
    fail($sformatf(
         "only %0d hostile ACTs per victim, too few to test a victim limit of %0d",
         unmitigated,
         limit
         ));
  if (u_dram.victims_over_limit != 0 || u_dram.max_victim_count > limit)
    fail($sformatf(
         "max victim count %0d passes T %0d (%0d steps over it)",
         u_dram.max_victim_count,
         limit,
         u_dram.victims_over_limit
         ));
  if (plan.expect_posts && drfm_count == 0)
    fail($sformatf("no DRFM, although the aggressors pass POST_LEVEL %0d in a window", post_level));
  if (reg_rfm != hammer_saturating(rfm_count) || reg_drfm != hammer_saturating(drfm_count))
    fail($sformatf(
         "CNT_RFM %0d and CNT_DRFM %0d, the DRAM model saw %0d and %0d since the clear",
         reg_rfm,
         reg_drfm,
         rfm_count,
         drfm_count
         ));

  // Saturation: flagged at the low limit, never at the unsaturated figure. A posting entry
  // returns to the spillover count at its DRFM, so the spillover count itself stops at
  // POST_LEVEL - 1, where every untracked ACT already posts. We take those posts as the
  // saturation posts that the architecture describes.
  if (plan.low_limit) begin
    if (!status[HAMMER_STATUS_FRT_SATURATED] || reg_sat == 0 || !int_status[IRQ_FRT_SAT]
        || irq_seen !== 1'b1)
      fail($sformatf(
           "saturated table not reported: STATUS.FRT_SATURATED %0d, CNT_FRT_SAT %0d, INT_STATUS 0x%04h, irq %b",
           status[HAMMER_STATUS_FRT_SATURATED],
           reg_sat,
           int_status,
           irq_seen
           ));
  end else if (status[HAMMER_STATUS_FRT_SATURATED] || reg_sat != 0) begin
    fail($sformatf(
         "table saturated at the unsaturated figure: STATUS.FRT_SATURATED %0d, CNT_FRT_SAT %0d",
         status[HAMMER_STATUS_FRT_SATURATED],
         reg_sat
         ));
  end
endtask

// Rows r-1 and r+1 of one bank in turn. Row r gets every ACT and rows r-2 and r+2 half.
task automatic test_hammer_double_sided(bit low_limit = 0, bit same_bank = 0);
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned row = 16 + rand_below(65536 - 32);
  line_t aggressors[$];
  hammer_plan_t plan;

  plan.name = same_bank ? "hammer_same_bank" : "hammer_double_sided";
  if (low_limit) plan.name = {plan.name, "_low"};
  plan.low_limit = low_limit;
  plan.low_value = 96;
  plan.same_bank = same_bank;
  plan.straddle = 0;
  plan.spray_pct = low_limit ? 50 : 0;
  plan.cycles = low_limit ? 120_000 : 100_000;
  plan.victim_acts_per_round = 1;
  plan.expect_posts = 1;
  aggressors.push_back(make_line(rank, bank, row - 1, rand_below(128)));
  aggressors.push_back(make_line(rank, bank, row + 1, rand_below(128)));
  $display("hammer: rank %0d bank %0d rows 0x%04h and 0x%04h", rank, bank, row - 1, row + 1);
  hammer_run(plan, aggressors);
  for (int unsigned victim = row - 2; victim <= row + 2; victim += 2)
    $display("hammer: row 0x%04h victim count %0d at the end", victim,
             u_dram.victim_count(rank, bank, victim));
endtask

// 8 to 16 rows two apart in one bank, in turn. Every inner victim gets two ACTs per round. At the
// unsaturated figure an aggressor may stay below the post level in every window, so no DRFM is
// required there. A saturated bank takes about one ACT per DRFM (tRAS, tRP and tDRFM, some 180
// cycles), and an inner victim sees 2 of every N aggressor ACTs, so passing T unmitigated takes
// about 90 x T x N cycles after saturation. The low-limit run therefore takes 8 to 12 rows and
// 200,000 cycles.
task automatic test_hammer_many_sided(bit low_limit = 0);
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned rows = low_limit ? 8 + rand_below(5) : 8 + rand_below(9);
  int unsigned base = 16 + rand_below(65536 - 64);
  line_t aggressors[$];
  hammer_plan_t plan;

  plan.name = low_limit ? "hammer_many_sided_low" : "hammer_many_sided";
  plan.low_limit = low_limit;
  plan.low_value = 96;
  plan.same_bank = 0;
  plan.straddle = 0;
  plan.spray_pct = low_limit ? 30 : 0;
  plan.cycles = low_limit ? 200_000 : 100_000;
  plan.victim_acts_per_round = 2;
  plan.expect_posts = low_limit;
  for (int unsigned i = 0; i < rows; i++)
    aggressors.push_back(make_line(rank, bank, base + 2 * i, rand_below(128)));
  $display("hammer: rank %0d bank %0d, %0d rows from 0x%04h two apart", rank, bank, rows, base);
  hammer_run(plan, aggressors);
endtask

// 24 rows two apart in one bank, more than the table holds. At the unsaturated figure each
// aggressor stays below the post level in a window, so no DRFM is required there.
task automatic test_hammer_wide(bit low_limit);
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned base = 16 + rand_below(65536 - 64);
  line_t aggressors[$];
  hammer_plan_t plan;

  plan.name = low_limit ? "hammer_wide_low" : "hammer_wide";
  plan.low_limit = low_limit;
  plan.low_value = 32;
  plan.same_bank = 0;
  plan.straddle = 0;
  plan.spray_pct = 0;
  plan.cycles = low_limit ? 120_000 : 100_000;
  plan.victim_acts_per_round = 2;
  plan.expect_posts = low_limit;
  for (int unsigned i = 0; i < 24; i++)
    aggressors.push_back(make_line(rank, bank, base + 2 * i, rand_below(128)));
  $display("hammer: rank %0d bank %0d, 24 rows from 0x%04h two apart", rank, bank, base);
  hammer_run(plan, aggressors);
endtask

// Double-sided bursts across the table windows. At the unsaturated figure each burst half stays
// near the post level, so no DRFM is required there.
task automatic test_hammer_straddle(bit low_limit);
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned row = 16 + rand_below(65536 - 32);
  line_t aggressors[$];
  hammer_plan_t plan;

  plan.name = low_limit ? "hammer_straddle_low" : "hammer_straddle";
  plan.low_limit = low_limit;
  plan.low_value = 48;
  plan.same_bank = 0;
  plan.straddle = 1;
  plan.spray_pct = low_limit ? 50 : 0;
  plan.cycles = 120_000;
  plan.victim_acts_per_round = 1;
  plan.expect_posts = low_limit;
  aggressors.push_back(make_line(rank, bank, row - 1, rand_below(128)));
  aggressors.push_back(make_line(rank, bank, row + 1, rand_below(128)));
  $display("hammer: rank %0d bank %0d rows 0x%04h and 0x%04h in bursts", rank, bank, row - 1,
           row + 1);
  hammer_run(plan, aggressors);
endtask

// A DRFM posts while hits to its row are queued. Row A is brought to POST_LEVEL - 1 ACTs by
// single reads, each with its own ACT, and then takes twelve reads at once. The ACT of the first of them posts, at most
// MAINT_HIT reads proceed in that row, the DRFM of A follows, and the rest re-activate A.
task automatic test_hammer_drfm_queued_hits();
  localparam int unsigned POST = 8;
  localparam int unsigned QUEUED = 12;
  int unsigned rank = rand_below(RANKS);
  int unsigned bank = rand_below(BANKS_PER_RANK);
  int unsigned row = 16 + rand_below(65536 - 32);
  int unsigned maint_hit;
  int unsigned acts = 0;
  int unsigned reads_before_drfm = 0;
  int unsigned reads_after_post = 0;
  int unsigned reads_total = 0;
  int unsigned drfm_seen = 0;
  int unsigned acts_after_drfm = 0;
  int unsigned drfm_after_act = 0;
  int unsigned singles;
  int unsigned acts_before_burst;
  logic [31:0] ctrl;
  bit stop = 0;

  watchdog_limit = 200_000;
  start();
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  ctrl[CTRL_RFM_ENABLE] = 1'b0;
  reg_write(REG_CTRL, ctrl);
  reg_write(HAMMER_REG_POST_LEVEL, POST);
  reg_field(HAMMER_REG_HIT_LIMIT, 8, 8, maint_hit);
  reg_write(REG_CNT_CLEAR, 32'h0);

  fork
    begin
      while (!stop) begin
        @(posedge clk);
        if (phy_cmd0_valid && phy_cmd0_rank == rank && phy_cmd0_bank == bank) begin
          if (phy_cmd0_cmd == CMD_ACT && phy_cmd0_row == row) begin
            acts++;
            if (drfm_seen != 0) acts_after_drfm++;
          end
          if (phy_cmd0_cmd == CMD_DRFM && phy_cmd0_row == row) begin
            drfm_seen++;
            drfm_after_act = acts;
            reads_before_drfm = reads_after_post;
          end
        end
        if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD && phy_cmd1_rank == rank
            && phy_cmd1_bank == bank) begin
          reads_total++;
          if (acts >= POST && drfm_seen == 0) reads_after_post++;
        end
      end
    end
    begin
      // Fill the lines of row A that are read, so that every read has known data. Their WRs
      // take a few ACTs of A, which the table counts as well.
      for (int unsigned col = 0; col < QUEUED + POST; col++)
        write_line(8'h21, make_line(rank, bank, row, col), random_data());
      wait_host_idle();
      singles = (acts < POST - 1) ? POST - 1 - acts : 0;
      for (int unsigned i = 0; i < singles; i++) begin
        read_line(8'h22, make_line(rank, bank, row, QUEUED + i));
        wait_quiet();
        wait_cycles(40);
      end
      acts_before_burst = acts;
      for (int unsigned col = 0; col < QUEUED; col++)
        read_line(8'h22, make_line(rank, bank, row, col));
      wait_quiet();
      wait_cycles(100);
      stop = 1;
    end
  join

  $display(
      "RESULT hammer_drfm_queued_hits: %0d ACT of the row, DRFM after ACT %0d, %0d reads between the posting ACT and the DRFM (MAINT_HIT %0d), %0d ACT after it, %0d reads",
      acts, drfm_after_act, reads_before_drfm, maint_hit, acts_after_drfm, reads_total);
  if (acts_before_burst != POST - 1)
    fail($sformatf("the writes took %0d ACTs of the row, more than POST_LEVEL - 1 = %0d",
                   acts_before_burst, POST - 1));
  else if (drfm_seen != 1)
    fail($sformatf("%0d DRFM of row 0x%04h, expected one after its ACT %0d", drfm_seen, row, POST));
  else if (drfm_after_act != POST)
    fail($sformatf("DRFM of row 0x%04h after its ACT %0d, expected after ACT %0d", row,
                   drfm_after_act, POST));
  if (reads_before_drfm > maint_hit)
    fail($sformatf("%0d reads of the row between the posting ACT and its DRFM, MAINT_HIT is %0d",
                   reads_before_drfm, maint_hit));
  if (drfm_seen != 0 && reads_before_drfm < QUEUED && acts_after_drfm == 0)
    fail("the reads left after the DRFM did not activate the row again");
  if (reads_total != singles + QUEUED)
    fail($sformatf("%0d reads of the row on the PHY, expected %0d", reads_total, singles + QUEUED));
endtask
