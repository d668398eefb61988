// STATUS.FRT_SATURATED and CNT_FRT_SAT across controller resets

localparam int unsigned RESET_SAT_RANK = 1;
localparam int unsigned RESET_SAT_BANK = 9;
localparam int unsigned RESET_SAT_POST_LEVEL = 2;
localparam int unsigned RESET_SAT_FILL_ROWS = 17;
localparam int unsigned RESET_SAT_POST_ROWS = 2;
localparam int unsigned RESET_SAT_DRFM_WAIT = 2_000;

int unsigned reset_sat_acts = 0;
int unsigned reset_sat_drfms = 0;

always @(posedge clk) begin : reset_sat_monitor
  if (rst_n === 1'b1 && phy_cmd0_valid === 1'b1 && phy_cmd0_rank == RANK_W'(RESET_SAT_RANK) &&
      phy_cmd0_bank == BANK_W'(RESET_SAT_BANK)) begin
    if (cmd_e'(phy_cmd0_cmd) == CMD_ACT) reset_sat_acts++;
    if (cmd_e'(phy_cmd0_cmd) == CMD_DRFM) reset_sat_drfms++;
  end
end

task automatic reset_sat_setup();
  logic [31:0] ctrl;
  reg_read(REG_CTRL, ctrl);
  ctrl[CTRL_SAMPLER_ENABLE] = 1'b0;
  reg_write_taken(REG_CTRL, ctrl, "CTRL.SAMPLER_ENABLE clear");
  reg_write(REG_POST_LEVEL, RESET_SAT_POST_LEVEL);
  reg_expect(REG_POST_LEVEL, RESET_SAT_POST_LEVEL, 32'hF_FFFF, "POST_LEVEL");
  reg_write(REG_INT_ENABLE, 32'h1 << IRQ_FRT_SAT);
  clear_interrupts();
endtask

task automatic reset_sat_read(output bit saturated, output int unsigned count,
                              output bit interrupt);
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  saturated = value[STATUS_FRT_SATURATED];
  reg_field(REG_CNT_FRT_SAT, 0, 16, count);
  reg_read(REG_INT_STATUS, value);
  interrupt = value[IRQ_FRT_SAT];
endtask

// New rows of the target bank, one read at a time
task automatic reset_sat_rows(int unsigned count, ref int unsigned row);
  for (int unsigned i = 0; i < count; i++) begin
    read_line(8'h0B, make_line(RESET_SAT_RANK, RESET_SAT_BANK, row++, 0));
    wait_quiet();
  end
  wait_cycles(16);
endtask

task automatic reset_sat_wait_drfms(int unsigned expected, string what);
  longint unsigned deadline = cycle + longint'(RESET_SAT_DRFM_WAIT);
  while (reset_sat_drfms < expected && cycle < deadline) @(posedge clk);
  if (reset_sat_drfms < expected)
    fail($sformatf("%s: %0d DRFM of rank %0d bank %0d by cycle %0d, expected %0d", what,
                   reset_sat_drfms, RESET_SAT_RANK, RESET_SAT_BANK, cycle, expected));
endtask

// Both registers must read 0 after a reset while no ACT has issued since
task automatic reset_sat_after_reset(string what, output bit saturated,
                                     output int unsigned count, output longint unsigned at);
  bit interrupt;
  at = cycle;
  reset_sat_read(saturated, count, interrupt);
  if (rank_activated[0] || rank_activated[1])
    fail($sformatf("%s: an ACT issued in cycle %0d before STATUS.FRT_SATURATED was read", what,
                   rank_activated[0] ? first_act_cycle[0] : first_act_cycle[1]));
  if (saturated || count != 0)
    fail($sformatf(
         "%s, before any ACT: STATUS.FRT_SATURATED reads %0b and CNT_FRT_SAT %0d in cycle %0d, expected 0 and 0",
         what, saturated, count, at));
endtask

// Seventeen new rows of one bank fill its 16 entries and bring the spillover count to 1, and
// from then on every new row posts. The sampler is off so that every post comes from the table.
task automatic reset_sat_post(string what, ref int unsigned row, output bit saturated,
                              output int unsigned count, output longint unsigned at);
  bit          interrupt;
  int unsigned drfm_base;
  reset_sat_setup();

  reset_sat_rows(RESET_SAT_FILL_ROWS, row);
  reset_sat_read(saturated, count, interrupt);
  if (saturated || count != 0 || interrupt)
    fail($sformatf(
         "%s: the %0d rows that fill the table set STATUS.FRT_SATURATED %0b, CNT_FRT_SAT %0d, IRQ_FRT_SAT %0b",
         what, RESET_SAT_FILL_ROWS, saturated, count, interrupt));

  drfm_base = reset_sat_drfms;
  reset_sat_rows(RESET_SAT_POST_ROWS, row);
  at = cycle;
  reset_sat_read(saturated, count, interrupt);
  if (!saturated || count != RESET_SAT_POST_ROWS || !interrupt)
    fail($sformatf(
         "%s: %0d new rows with the spillover count at %0d: STATUS.FRT_SATURATED %0b, CNT_FRT_SAT %0d, IRQ_FRT_SAT %0b in cycle %0d, expected 1, %0d and 1",
         what, RESET_SAT_POST_ROWS, RESET_SAT_POST_LEVEL - 1, saturated, count, interrupt, at,
         RESET_SAT_POST_ROWS));
  if (irq !== 1'b1) fail($sformatf("%s: irq low with IRQ_FRT_SAT set and enabled", what));
  reset_sat_wait_drfms(drfm_base + RESET_SAT_POST_ROWS, {what, ", saturation posts"});
endtask

task automatic test_reset_frt_saturated();
  int unsigned     first_row = 16 + rand_below(65536 - 128);
  int unsigned     row = first_row;
  bit              saturated;
  bit              interrupt;
  int unsigned     count;
  int unsigned     guard;
  int unsigned     guard_acts;
  int unsigned     guard_drfms;
  longint unsigned power_up_at;
  longint unsigned first_post_at;
  longint unsigned warm_reset_end;
  longint unsigned warm_read_at;
  longint unsigned cold_read_at;
  longint unsigned second_post_at;
  bit              first_saturated;
  int unsigned     first_count;
  bit              second_saturated;
  int unsigned     second_count;
  bit              warm_saturated;
  int unsigned     warm_count;
  bit              cold_saturated;
  int unsigned     cold_count;
  bit              guard_saturated;
  int unsigned     guard_count;

  watchdog_limit = 30_000;

  // Power-up
  start();
  reset_sat_after_reset("after the power-up reset", saturated, count, power_up_at);

  reset_sat_post("before the reset", row, first_saturated, first_count, first_post_at);

  // Reset with the DRAM kept. The guard that it starts posts a DRFM for every ACT, and we read
  // the registers before scheduling is enabled, so no ACT can have issued.
  reset_dut();
  warm_reset_end = reset_end_cycle;
  wait_recovered();
  reset_sat_after_reset("after the reset with the DRAM kept", warm_saturated, warm_count,
                        warm_read_at);

  // Guard posts are not saturation posts, so the same rows must leave both registers at 0
  restore_after_reset();
  reset_sat_setup();
  reg_field(REG_STATUS, STATUS_GUARD_R0 + RESET_SAT_RANK, 1, guard);
  if (guard == 0)
    fail($sformatf("STATUS.GUARD_R%0d reads 0 after the reset with the DRAM kept",
                   RESET_SAT_RANK));
  guard_acts = reset_sat_acts;
  guard_drfms = reset_sat_drfms;
  reset_sat_rows(RESET_SAT_FILL_ROWS + RESET_SAT_POST_ROWS, row);
  guard_acts = reset_sat_acts - guard_acts;
  reset_sat_wait_drfms(guard_drfms + guard_acts, "under the guard");
  guard_drfms = reset_sat_drfms - guard_drfms;
  if (guard_acts < RESET_SAT_FILL_ROWS + RESET_SAT_POST_ROWS)
    fail($sformatf("under the guard %0d reads of new rows gave %0d ACTs",
                   RESET_SAT_FILL_ROWS + RESET_SAT_POST_ROWS, guard_acts));
  reset_sat_read(guard_saturated, guard_count, interrupt);
  if (guard_saturated || guard_count != 0 || interrupt)
    fail($sformatf(
         "under the guard %0d ACTs and their DRFMs set STATUS.FRT_SATURATED %0b, CNT_FRT_SAT %0d, IRQ_FRT_SAT %0b, expected 0, 0 and 0",
         guard_acts, guard_saturated, guard_count, interrupt));

  // The guard lasts a row period, so the second saturation round follows a power-up reset,
  // which starts no guard
  fork
    cold_start();
    begin
      wait (rst_n === 1'b0);
      @(posedge clk);
      u_dram.power_on();
    end
  join
  reset_sat_after_reset("after the second power-up reset", cold_saturated, cold_count,
                        cold_read_at);
  reg_field(REG_STATUS, STATUS_GUARD_R0 + RESET_SAT_RANK, 1, guard);
  if (guard != 0)
    fail($sformatf(
         "STATUS.GUARD_R%0d reads 1 after a power-up reset, so no saturation post can follow",
         RESET_SAT_RANK));

  reset_sat_post("after the resets", row, second_saturated, second_count, second_post_at);

  $display("RESULT reset_frt_saturated: rows from 0x%04h, FRT_SATURATED/CNT_FRT_SAT %0b/%0d at power-up in cycle %0d, %0b/%0d in cycle %0d after the posts, reset with the DRAM kept ending in cycle %0d, %0b/%0d in cycle %0d before any ACT, %0d guard ACTs and %0d DRFMs leaving %0b/%0d, %0b/%0d after a power-up reset in cycle %0d, then %0b/%0d in cycle %0d",
           first_row, saturated, count, power_up_at, first_saturated, first_count,
           first_post_at, warm_reset_end, warm_saturated, warm_count, warm_read_at, guard_acts,
           guard_drfms, guard_saturated, guard_count, cold_saturated, cold_count, cold_read_at,
           second_saturated, second_count, second_post_at);
endtask
