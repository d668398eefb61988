// Cycle in which each refresh falls due, from STATUS reads around the due cycle

localparam int unsigned DUE_INTERVALS = 6;
localparam int unsigned DUE_READS = 6;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     data;
} due_read_t;

bit        due_watch = 0;
due_read_t due_reads[$];

always @(posedge clk) begin : due_monitor
  if (due_watch && psel && penable && pready && !pwrite && paddr == REG_STATUS)
    due_reads.push_back('{cycle, prdata});
end

// STATUS reads from a few cycles before each due cycle, with the start moved by one cycle from
// one interval to the next so that the reads meet every cycle next to a due cycle. A read in the
// due cycle must see the count before it, and one in the next cycle the count one higher,
// because no refresh can be paid before it falls due.
task automatic due_probe(longint unsigned dues[$], string what);
  bit          seen_due = 0;
  bit          seen_after = 0;
  logic [31:0] status;
  string       trace = "";
  foreach (dues[k]) begin
    longint unsigned due = dues[k];
    due_reads.delete();
    race_wait_until(due - 8 + k % 3);
    due_watch = 1;
    repeat (DUE_READS) reg_read(REG_STATUS, status);
    due_watch = 0;
    trace = {trace, $sformatf(" due %0d:", due)};
    foreach (due_reads[i]) begin
      longint unsigned at = due_reads[i].cycle;
      trace = {trace, $sformatf(" %0d=%0d", at, due_reads[i].data[STATUS_OWED_R0+:4])};
      for (int unsigned r = 0; r < RANKS; r++) begin
        int unsigned owed = due_reads[i].data[(r == 0 ? STATUS_OWED_R0 : STATUS_OWED_R1)+:4];
        if (at <= due && owed != 0)
          fail($sformatf("%s: STATUS.OWED_R%0d reads %0d in cycle %0d, before the refresh due in cycle %0d is owed",
                         what, r, owed, at, due));
        if (at == due + 1 && owed != 1)
          fail($sformatf("%s: STATUS.OWED_R%0d reads %0d in cycle %0d, the cycle after the refresh falls due in cycle %0d",
                         what, r, owed, at, due));
      end
      if (at == due) seen_due = 1;
      if (at == due + 1) seen_after = 1;
    end
    wait_cycles(200);
  end
  $display("RESULT refresh_due_cycle: %s, STATUS.OWED_R0 by cycle:%s", what, trace);
  if (!seen_due || !seen_after)
    fail($sformatf("%s: no STATUS read in a due cycle or in the cycle after one", what));
endtask

// Due cycles of refreshes whose nCK lies start_nck + k x refi apart, each in the first cycle that
// starts at or after it
function automatic void due_cycles(longint unsigned start_nck, int unsigned refi,
                                   int unsigned count, ref longint unsigned dues[$]);
  dues.delete();
  for (int unsigned k = 1; k <= count; k++)
    dues.push_back((start_nck + k * refi + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE);
endfunction

task automatic test_refresh_due_cycle();
  localparam int unsigned ODD_REFI = TIMING_DEFAULT.refi + 1;
  timing_t         odd = TIMING_DEFAULT;
  longint unsigned dues[$];
  longint unsigned interval = TIMING_DEFAULT.refi / NCK_PER_CYCLE;
  longint unsigned last_nck;
  longint unsigned clear_end;
  longint unsigned set_end;
  longint unsigned next_due;
  logic     [31:0] ctrl;

  watchdog_limit = 4 * (DUE_INTERVALS + 2) * (TIMING_DEFAULT.refi / NCK_PER_CYCLE) + 20_000;

  // From the rise of phy_init_done
  start();
  due_cycles(NCK_PER_CYCLE * init_cycle, TIMING_DEFAULT.refi, DUE_INTERVALS, dues);
  due_probe(dues, "after the rise of phy_init_done");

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
  due_probe(dues, "after a clear and a set of REF_ENABLE");

  // At a tREFI one nCK above a multiple of 4 the due cycles round up. The interval running at
  // the swap keeps its length, and every later one takes the new tREFI.
  last_nck = NCK_PER_CYCLE * (next_due + (DUE_INTERVALS - 1) * interval);
  wait_cycles(500);
  odd.refi = 16'(ODD_REFI);
  commit_timing(odd);
  while (last_nck + TIMING_DEFAULT.refi <= NCK_PER_CYCLE * cycle) last_nck += TIMING_DEFAULT.refi;
  last_nck += TIMING_DEFAULT.refi;
  due_cycles(last_nck, ODD_REFI, DUE_INTERVALS, dues);
  due_probe(dues, "at tREFI 9,361 nCK");

  pass();
endtask
