// A MARK write with CLEAR that meets the bucket rise of a corrected line

localparam int unsigned MARK_BUCKET_THRESHOLD = 2;
localparam int unsigned MARK_BUCKET_DEVICE = 3;
localparam int unsigned MARK_BUCKET_FIRST_SKEW = 22;
localparam int unsigned MARK_BUCKET_LAST_SKEW = 46;

// Outcomes of one trial, by the bucket a probe read finds and the records of the race
typedef enum int unsigned {
  MARK_BUCKET_CROSSED,   // DEV_MARKED before the clear, bucket 0
  MARK_BUCKET_DROPPED,   // crossing dropped by the clear, bucket 0
  MARK_BUCKET_COUNTED,   // rise counted in the emptied bucket, bucket 1
  MARK_BUCKET_OTHER
} mark_bucket_e;

// Pin cycles of the last read-data valid and of the last access cycle of a MARK write
longint unsigned mark_bucket_valid_cycle;
longint unsigned mark_bucket_write_end;

always @(posedge clk) begin : mark_bucket_monitor
  if (phy_rd_valid === 1'b1) mark_bucket_valid_cycle = cycle;
  if (psel && penable && pready && pwrite && paddr == REG_MARK) mark_bucket_write_end = cycle;
end

function automatic string mark_bucket_name(mark_bucket_e outcome);
  case (outcome)
    MARK_BUCKET_CROSSED: return "crossed before the clear";
    MARK_BUCKET_DROPPED: return "crossing dropped";
    MARK_BUCKET_COUNTED: return "rise counted after the clear";
    default:           return "other";
  endcase
endfunction

task automatic mark_bucket_clear_rank();
  reg_write(REG_MARK, (32'h1 << MARK_CLEAR));
  wait_cycles(4);
endtask

// One corrected read of the line, then its records
task automatic mark_bucket_read(line_t line, ref record_t records[$]);
  read_line(8'h31, line);
  wait_quiet();
  wait_cycles(20);
  pop_records(records);
endtask

// Rank 0 is cleared and one corrected read puts device 3's bucket at 1. The racing read is then
// issued and the CLEAR is launched skew cycles after its AR handshake. A probe read afterwards
// crosses only if the bucket was left at 1.
task automatic mark_bucket_trial(line_t line, int unsigned skew, output mark_bucket_e outcome,
                               output longint signed distance);
  record_t         records[$];
  longint unsigned ar_at;
  bit              valid;
  int unsigned     device;
  int unsigned     race_marked;
  int unsigned     probe_marked;

  // Prime
  mark_bucket_clear_rank();
  clear_interrupts();
  mark_bucket_read(line, records);
  read_mark(0, valid, device);
  if (valid || count_records(records, EV_DEV_MARKED) != 0)
    fail($sformatf("skew %0d: rank 0 marked by the first corrected read", skew));

  // Race
  fork
    read_line(8'h32, line);
  join_none
  wait_ar_handshake(ar_at);
  wait_cycles(skew);
  mark_bucket_clear_rank();
  wait_quiet();
  wait_cycles(20);
  distance = longint'(mark_bucket_write_end) - longint'(mark_bucket_valid_cycle);
  pop_records(records);
  race_marked = count_records(records, EV_DEV_MARKED);
  read_mark(0, valid, device);
  if (valid)
    fail($sformatf(
         "skew %0d: MARK CLEAR ending %0d cycles after the read-data valid leaves rank 0 marked at device %0d (%0d DEV_MARKED records)",
         skew, distance, device, race_marked));
  if (count_records(records, EV_SECOND_DEV) != 0)
    fail($sformatf("skew %0d: SECOND_DEV record in the race", skew));

  // Probe
  mark_bucket_read(line, records);
  probe_marked = count_records(records, EV_DEV_MARKED);
  read_mark(0, valid, device);
  if (probe_marked != 0 && !(valid && device == MARK_BUCKET_DEVICE))
    fail($sformatf("skew %0d: DEV_MARKED record from the probe but no mark of device %0d",
                   skew, MARK_BUCKET_DEVICE));

  if (race_marked == 1 && probe_marked == 0) outcome = MARK_BUCKET_CROSSED;
  else if (race_marked == 0 && probe_marked == 0) outcome = MARK_BUCKET_DROPPED;
  else if (race_marked == 0 && probe_marked == 1) outcome = MARK_BUCKET_COUNTED;
  else outcome = MARK_BUCKET_OTHER;
  $display("[%0d] mark_clear_bucket skew %0d: write end %0d cycles after the valid, %s", cycle,
           skew, distance, mark_bucket_name(outcome));
  if (outcome == MARK_BUCKET_OTHER)
    fail($sformatf(
         "skew %0d: %0d DEV_MARKED records in the race and %0d from the probe",
         skew, race_marked, probe_marked));
endtask

// The outcome depends only on the distance from the line's report to the write, so the trials
// must give one distance with the dropped crossing, the counted rise at every smaller distance
// and the crossing at every larger one. The distance just below the dropped one is the race
// itself, a line reported in the last cycle of the write.
task automatic test_mark_clear_bucket();
  line_t           line;
  mark_bucket_e      outcomes [longint signed];
  mark_bucket_e      outcome;
  longint signed   distance;
  longint signed   dropped_at;
  int unsigned     dropped_count = 0;

  watchdog_limit = 400_000;
  start();
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  program_buckets(MARK_BUCKET_THRESHOLD);
  line = random_line_of_rank(0);
  write_line(8'h30, line, random_data());
  wait_host_idle();
  corrupt_line(line, symbol_mask(MARK_BUCKET_DEVICE, 0));

  for (int unsigned skew = MARK_BUCKET_FIRST_SKEW; skew <= MARK_BUCKET_LAST_SKEW && !verdict_given;
       skew++) begin
    mark_bucket_trial(line, skew, outcome, distance);
    if (outcomes.exists(distance) && outcomes[distance] != outcome)
      fail($sformatf("distance %0d gave both '%s' and '%s'", distance,
                     mark_bucket_name(outcomes[distance]), mark_bucket_name(outcome)));
    outcomes[distance] = outcome;
  end
  if (verdict_given) return;

  foreach (outcomes[d])
    if (outcomes[d] == MARK_BUCKET_DROPPED) begin
      dropped_at = d;
      dropped_count++;
    end
  if (dropped_count != 1)
    fail($sformatf("%0d distances gave a dropped crossing, expected exactly one", dropped_count));
  else if (!outcomes.exists(dropped_at - 1) || !outcomes.exists(dropped_at + 1))
    fail($sformatf("the trials missed a distance next to the dropped crossing at %0d", dropped_at));
  else
    foreach (outcomes[d])
      if (d < dropped_at && outcomes[d] != MARK_BUCKET_COUNTED)
        fail($sformatf("distance %0d, below the dropped crossing at %0d, gave '%s'", d,
                       dropped_at, mark_bucket_name(outcomes[d])));
      else if (d > dropped_at && outcomes[d] != MARK_BUCKET_CROSSED)
        fail($sformatf("distance %0d, above the dropped crossing at %0d, gave '%s'", d,
                       dropped_at, mark_bucket_name(outcomes[d])));
  if (verdict_given) return;

  $display(
      "RESULT mark_clear_bucket: %0d distances, crossing dropped at a write end %0d cycles after the valid, rise counted in the emptied bucket at %0d and below",
      outcomes.num(), dropped_at, dropped_at - 1);
endtask
