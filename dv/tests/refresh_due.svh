// Cycle in which each refresh falls due, from STATUS reads placed at the due cycles

localparam int unsigned DUE_INTERVALS = 6;
localparam int unsigned DUE_TRIALS = 2;
localparam int unsigned DUE_READ_SPACING = 4;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     data;
} due_read_t;

bit              due_watch = 0;
due_read_t       due_reads[$];
longint unsigned due_read_lag = 0;

always @(posedge clk) begin : due_monitor
  if (due_watch && psel && penable && pready && !pwrite && paddr == REG_STATUS)
    due_reads.push_back('{cycle, prdata});
end

// Cycles from the launch of a STATUS read on an idle APB master to its last access cycle
task automatic due_calibrate();
  logic     [31:0] status;
  longint unsigned launch;
  due_reads.delete();
  race_wait_until(cycle + 4);
  launch = cycle;
  due_watch = 1;
  reg_read(REG_STATUS, status);
  due_watch = 0;
  if (due_reads.size() != 1) begin
    fail($sformatf("%0d STATUS reads seen on the APB pins for one read", due_reads.size()));
    return;
  end
  due_read_lag = due_reads[0].cycle - launch;
endtask

// Two APB reads end at least two cycles apart, so one interval can have a read in its due cycle
// or in the cycle after it, not both. Trial 0 reads in every due cycle and trial 1 in every cycle
// after one, each with a read DUE_READ_SPACING cycles either side. A read in or before the due
// cycle must see no refresh owed and one in the next cycle one owed, because the count rises in
// the cycle after the due cycle and falls only in the cycle after the command that pays.
task automatic due_probe(longint unsigned dues[$], int unsigned trial, string what);
  logic  [31:0] status;
  string        trace = "";
  string        name = $sformatf("%s, trial %0d", what, trial);
  foreach (dues[k]) begin
    longint unsigned due = dues[k];
    longint unsigned target = due + trial;
    bit              placed = 0;
    due_reads.delete();
    due_watch = 1;
    for (int i = -1; i <= 1; i++) begin
      race_wait_until(longint'(target) + i * longint'(DUE_READ_SPACING) - longint'(due_read_lag));
      reg_read(REG_STATUS, status);
    end
    due_watch = 0;
    trace = {trace, $sformatf(" due %0d:", due)};
    foreach (due_reads[i]) begin
      longint unsigned at = due_reads[i].cycle;
      trace = {trace, $sformatf(" %0d=%0d/%0d", at, due_reads[i].data[STATUS_OWED_R0+:4],
                                due_reads[i].data[STATUS_OWED_R1+:4])};
      for (int unsigned r = 0; r < RANKS; r++) begin
        int unsigned owed = due_reads[i].data[(r == 0 ? STATUS_OWED_R0 : STATUS_OWED_R1)+:4];
        if (at <= due && owed != 0)
          fail($sformatf("%s: STATUS.OWED_R%0d reads %0d in cycle %0d, before the refresh due in cycle %0d is owed",
                         name, r, owed, at, due));
        if (at == due + 1 && owed != 1)
          fail($sformatf("%s: STATUS.OWED_R%0d reads %0d in cycle %0d, the cycle after the refresh falls due in cycle %0d",
                         name, r, owed, at, due));
      end
      if (at == target) placed = 1;
    end
    if (!placed)
      fail($sformatf("%s: no STATUS read in cycle %0d for the refresh due in cycle %0d, so the stimulus missed its purpose",
                     name, target, due));
    wait_cycles(200);
  end
  $display("RESULT refresh_due_cycle: %s, STATUS.OWED_R0/OWED_R1 by cycle:%s", name, trace);
endtask

// Due cycles of refreshes whose nCK lies start_nck + k x refi apart, each in the first cycle that
// starts at or after it
function automatic void due_cycles(longint unsigned start_nck, int unsigned refi,
                                   int unsigned count, ref longint unsigned dues[$]);
  dues.delete();
  for (int unsigned k = 1; k <= count; k++)
    dues.push_back((start_nck + k * refi + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE);
endfunction

// Power-up with the register reset values, so the next trial meets the same due cycles
task automatic due_power_up();
  timing_active = TIMING_DEFAULT;
  ref_postpone = REF_CFG_POSTPONE_RESET;
  ref_same_bank = 0;
  ref_enable = 1;
  fork
    cold_start();
    begin
      wait (rst_n === 1'b0);
      @(posedge clk);
      u_dram.power_on();
    end
  join
endtask

task automatic test_refresh_due_cycle();
  localparam int unsigned ODD_REFI = TIMING_DEFAULT.refi + 1;
  longint unsigned interval = TIMING_DEFAULT.refi / NCK_PER_CYCLE;

  watchdog_limit = DUE_TRIALS * (4 * (DUE_INTERVALS + 2) * interval + 20_000);

  for (int unsigned trial = 0; trial < DUE_TRIALS && !verdict_given; trial++) begin
    timing_t         odd = TIMING_DEFAULT;
    longint unsigned dues[$];
    longint unsigned last_nck;
    longint unsigned clear_end;
    longint unsigned set_end;
    longint unsigned next_due;
    logic     [31:0] ctrl;

    // From the rise of phy_init_done
    if (trial == 0) start();
    else due_power_up();
    due_calibrate();
    due_cycles(NCK_PER_CYCLE * init_cycle, TIMING_DEFAULT.refi, DUE_INTERVALS, dues);
    due_probe(dues, trial, "after the rise of phy_init_done");

    // Across a clear and a set of REF_ENABLE the timer holds its count, so every due cycle after
    // the set moves on by the cycles between the two writes
    wait_cycles(1000);
    race_offset = REG_CTRL;
    race_write_end = 0;
    set_refresh(0, 0, ref_postpone);
    clear_end = race_write_end;
    wait_cycles(100);
    race_write_end = 0;
    reg_read(REG_CTRL, ctrl);
    ctrl[CTRL_REF_ENABLE] = 1'b1;
    reg_write_taken(REG_CTRL, ctrl, "CTRL.REF_ENABLE set");
    ref_enable = 1;
    u_dram.set_refresh(1, ref_same_bank, ref_postpone);
    set_end = race_write_end;
    if (clear_end == 0 || set_end == 0) fail("CTRL write not seen on the APB pins");
    next_due = init_cycle + interval;
    while (next_due <= clear_end) next_due += interval;
    next_due += set_end - clear_end;
    due_cycles(NCK_PER_CYCLE * (next_due - interval), TIMING_DEFAULT.refi, DUE_INTERVALS, dues);
    due_probe(dues, trial, "after a clear and a set of REF_ENABLE");

    // At a tREFI one nCK above a multiple of 4 the due cycles round up. The interval running at
    // the swap keeps its length, and every later one takes the new tREFI.
    last_nck = NCK_PER_CYCLE * (next_due + (DUE_INTERVALS - 1) * interval);
    wait_cycles(500);
    odd.refi = 16'(ODD_REFI);
    commit_timing(odd);
    while (last_nck + TIMING_DEFAULT.refi <= NCK_PER_CYCLE * cycle) last_nck += TIMING_DEFAULT.refi;
    last_nck += TIMING_DEFAULT.refi;
    due_cycles(last_nck, ODD_REFI, DUE_INTERVALS, dues);
    due_probe(dues, trial, "at tREFI 9,361 nCK");
  end

  pass();
endtask
