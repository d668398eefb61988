// Reads whose forward decision meets the merge result of their line's write or scrub slot

typedef enum int unsigned {
  RACE_UNCORRECTABLE,
  RACE_LOST,
  RACE_CLEAN,
  RACE_CORRECTABLE
} race_variant_e;

typedef struct {
  longint unsigned at;
  line_t           line;
  logic [7:0]      id;
} race_read_t;

// Reads waiting for their cycle, in cycle order. A read pushed at the falling edge of cycle c
// has its AR handshake in cycle c + race_lead while ARREADY is high.
race_read_t      race_plan     [$];
longint unsigned race_lead = 1;

// R beats of the tracked lines, and the data of every tracked line, to name a beat that
// carries another line's contents
bit              race_capture = 0;
line_t           race_line_of  [logic [7:0]];
data_t           race_data_of  [line_t];
int unsigned     race_okay     [line_t];
int unsigned     race_slverr   [line_t];
int unsigned     race_foreign = 0;

// Reference cycle of each line's race (its merge return or its patrol RD)
longint unsigned race_origin   [line_t];
longint unsigned race_from = 0;

function automatic longint unsigned race_last_ar(logic [7:0] id);
  for (int i = u_sb.ar_entries.size() - 1; i >= 0; i--)
    if (u_sb.ar_entries[i].id == id) return u_sb.ar_entries[i].cycle;
  return 0;
endfunction

always @(posedge clk)
  if (race_capture && s_axi_rvalid && s_axi_rready && race_line_of.exists(s_axi_rid)) begin
    automatic line_t own = race_line_of[s_axi_rid];
    if (s_axi_rresp == RESP_OKAY) race_okay[own] = race_okay.exists(own) ? race_okay[own] + 1 : 1;
    else race_slverr[own] = race_slverr.exists(own) ? race_slverr[own] + 1 : 1;
    if (s_axi_rresp == RESP_OKAY)
      foreach (race_data_of[other])
        if (other != own && race_data_of[other] == s_axi_rdata) begin
          automatic longint unsigned origin = race_origin.exists(own) ? race_origin[own] :
              u_mon.first_rd_after(own, race_from);
          automatic longint unsigned ar = race_last_ar(s_axi_rid);
          race_foreign++;
          $display("[%0d] race: R ID 0x%02h of line 0x%07h OKAY with the data of line 0x%07h, AR in cycle %0d, %0d cycles after the reference cycle %0d",
                   cycle, s_axi_rid, own, other, ar, int'(ar) - int'(origin), origin);
        end
  end

function automatic void race_plan_add(longint unsigned at, line_t line, logic [7:0] id);
  int unsigned index = race_plan.size();
  while (index > 0 && race_plan[index-1].at > at) index--;
  race_plan.insert(index, '{at, line, id});
  race_line_of[id] = line;
endfunction

// Hand over every read due by the next edge, at a falling edge so the BFM order is fixed
task automatic race_issue_due();
  while (race_plan.size() != 0 && race_plan[0].at <= cycle + race_lead) begin
    read_line(race_plan[0].id, race_plan[0].line);
    void'(race_plan.pop_front());
  end
endtask

task automatic race_issue_all();
  while (race_plan.size() != 0 && !verdict_given) begin
    @(negedge clk);
    race_issue_due();
  end
endtask

// Handshake lead of the BFM, from one read of a line outside the sweep
task automatic race_calibrate(line_t line);
  longint unsigned handed;
  longint unsigned at;
  write_line(8'h01, line, random_data());
  wait_host_idle();
  @(negedge clk);
  handed = cycle;
  read_line(8'h01, line);
  wait_ar_handshake(at);
  race_lead = at - handed;
  wait_quiet();
endtask

function automatic raw_t race_symbol(int unsigned beat, int unsigned device);
  raw_t mask = '0;
  mask[raw_bit(beat, device)+:8] = 8'(1 + rand_below(255));
  return mask;
endfunction

function automatic string race_variant_name(race_variant_e variant);
  case (variant)
    RACE_UNCORRECTABLE: return "uncorrectable";
    RACE_LOST: return "lost merge read";
    RACE_CLEAN: return "clean";
    default: return "correctable";
  endcase
endfunction

// AR handshakes of a line's reads, as offsets from a reference cycle
function automatic void race_offsets(line_t line, longint unsigned from, longint unsigned origin,
                                     ref int offsets[$]);
  offsets.delete();
  foreach (u_sb.ar_entries[i])
    if (u_sb.ar_entries[i].line == line && u_sb.ar_entries[i].cycle >= from)
      offsets.push_back(int'(u_sb.ar_entries[i].cycle) - int'(origin));
endfunction

// Reads of the given lines still without their R beat, with their AR offsets
function automatic string race_unanswered(line_t lines[$], longint unsigned origins[$]);
  string text = "";
  foreach (model.rd_pending[id])
    foreach (model.rd_pending[id][n]) begin
      line_t line = model.rd_pending[id][n].addr[34:6];
      foreach (lines[i])
        if (lines[i] == line)
          text = {text, $sformatf(" ARID 0x%02h line 0x%07h AR in cycle %0d (offset %0d);", id, line,
                                  model.rd_pending[id][n].ar_cycle,
                                  int'(model.rd_pending[id][n].ar_cycle) - int'(origins[i]))};
    end
  return text;
endfunction

// Wait up to limit cycles for every read and write handed to the BFM
task automatic race_drain(longint unsigned limit, output bit drained);
  longint unsigned begin_cycle = cycle;
  drained = 1;
  while (!u_axi.idle() || model.outstanding_reads() != 0 || model.outstanding_writes() != 0) begin
    @(posedge clk);
    if (cycle - begin_cycle > limit || verdict_given) begin
      drained = 0;
      return;
    end
  end
endtask

// Case A. A one-beat partial write to line L takes a slot, and its merge read issues in cycle m
// and returns in k = m + RD_LATENCY. One-line reads of L, one ARID each, then have their AR
// handshakes two cycles apart from k - 8, starting on even offsets in even rounds and odd ones
// in odd rounds, so the rounds together place an AR in every cycle of the window and one of
// them meets the merge result in its split stage whatever the decoder path. With L
// uncorrectable, or clean with its merge read's data lost by the PHY, every read forwarded
// from the slot is poisoned and every read sent to DRAM after the mark is poisoned too (lost
// data) or returns the old line (lost valid). The clean and correctable lines return the write.
task automatic test_merge_forward_race(race_variant_e variant);
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned READS = 18;
  localparam int WINDOW_FIRST = -8;
  localparam int WINDOW_LAST = 24;
  localparam longint unsigned ROUND_LIMIT = 5000;
  localparam strb_t PARTIAL = 64'h0000_00FF_FFFF_0000;
  int unsigned     covered       [int];
  int unsigned     in_window = 0;
  int unsigned     race_reads = 0;
  int unsigned     holes = 0;
  int unsigned     forwarded = 0;
  int unsigned     slverr_total = 0;
  int unsigned     okay_total = 0;
  string           name = test_name;
  string           hole_list = "";

  watchdog_limit = 200_000;
  wr_quiet_start();
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  race_calibrate(make_line(1, 30, 3990, 5));
  u_sb.ar_log = 1;
  race_capture = 1;
  if (variant == RACE_LOST) model.poison_budget = ROUNDS * READS;

  for (int unsigned round = 0; round < ROUNDS && !verdict_given; round++) begin
    line_t           line = make_line(round % 2, (7 * round + 3) % BANKS_PER_RANK, 4000 + round,
                                      (13 * round + 2) % 128);
    data_t           old = random_data();
    line_t           lines   [$];
    longint unsigned origins [$];
    int              offsets [$];
    longint unsigned w_cycle;
    longint unsigned merge_rd = 0;
    longint unsigned k;
    longint unsigned first;
    int unsigned     rds;
    int unsigned     poison_before = model.poison_used;
    bit              drained;

    write_line(8'h01, line, old);
    wait_host_idle();
    race_data_of[line] = old;
    race_okay[line] = 0;
    race_slverr[line] = 0;

    // Line faults
    case (variant)
      RACE_UNCORRECTABLE: begin
        corrupt_line(line, race_symbol(4, 2) | race_symbol(5, 8));
        model.set_fault(line, FAULT_UNCORRECTABLE);
      end
      RACE_CORRECTABLE: begin
        corrupt_line(line, race_symbol(4, 2));
        model.set_fault(line, FAULT_CORRECTABLE);
      end
      default: ;
    endcase

    write_line(8'h02, line, random_data(), PARTIAL);
    wait_w_handshake(w_cycle);

    // A lost merge read drops the write, so the line keeps the old data and the write fails
    if (variant == RACE_LOST) begin
      line_state state = model.get(line);
      state.data = old;
      void'(state.history.pop_back());
      foreach (model.aw_order[i])
        if (model.aw_order[i].id == 8'h02) begin
          model.aw_order[i].doomed = 1;
          model.aw_order[i].partial_lines.delete();
        end
    end

    // Merge read on the PHY
    while (merge_rd == 0 && cycle - w_cycle < 2000) begin
      @(negedge clk);
      merge_rd = u_mon.first_rd_after(line, w_cycle);
    end
    if (merge_rd == 0) begin
      fail($sformatf("%s round %0d: no merge read of line 0x%07h within 2000 cycles of its W beat",
                     name, round, line));
      return;
    end
    if (variant == RACE_LOST) u_dram.drop_next_return();
    k = merge_rd + longint'(rd_latency);
    race_origin[line] = k;

    // One-line reads across the merge return
    first = k - longint'(-WINDOW_FIRST) + longint'(round % 2);
    for (int unsigned n = 0; n < READS; n++)
      race_plan_add(first + 2 * n, line, 8'h40 + 8'(n));
    race_issue_all();
    lines.push_back(line);
    origins.push_back(k);
    race_drain(ROUND_LIMIT, drained);
    race_offsets(line, w_cycle, k, offsets);
    rds = u_mon.reads_of(line);
    foreach (offsets[i]) begin
      covered[offsets[i]] = covered.exists(offsets[i]) ? covered[offsets[i]] + 1 : 1;
      if (offsets[i] >= WINDOW_FIRST && offsets[i] <= WINDOW_LAST) in_window++;
      if (offsets[i] >= 0 && offsets[i] <= 8) race_reads++;
    end
    $display("%s round %0d: line 0x%07h, merge read in cycle %0d, return in cycle %0d, %0d ARs at offsets %0d to %0d, %0d SLVERR and %0d OKAY, %0d RDs of the line in all",
             name, round, line, merge_rd, k, offsets.size(), offsets.size() != 0 ? offsets[0] : 0,
             offsets.size() != 0 ? offsets[offsets.size()-1] : 0, race_slverr[line], race_okay[line], rds);
    if (!drained) begin
      string missing = race_unanswered(lines, origins);
      $display("RESULT %s (%s): round %0d of %0d, %0d ARs in the window so far, %0d from the merge return to 8 cycles after it, reads unanswered %0d cycles after the sweep:%s",
               name, race_variant_name(variant), round, ROUNDS, in_window, race_reads, ROUND_LIMIT,
               missing);
      fail($sformatf("%s round %0d: %0d reads of line 0x%07h unanswered %0d cycles after the last AR (merge return in cycle %0d):%s",
                     name, round, model.outstanding_reads(), line, ROUND_LIMIT, k, missing));
      return;
    end
    slverr_total += race_slverr[line];
    okay_total += race_okay[line];
    if (variant == RACE_LOST && model.poison_used == poison_before)
      fail($sformatf("%s round %0d: no read of line 0x%07h forwarded from the slot whose merge read was lost",
                     name, round, line));
    if (variant == RACE_LOST) forwarded += model.poison_used - poison_before;
  end
  if (verdict_given) return;

  for (int o = WINDOW_FIRST; o <= WINDOW_LAST; o++)
    if (!covered.exists(o)) begin
      holes++;
      hole_list = {hole_list, $sformatf(" %0d", o)};
    end
  $display("RESULT %s (%s): %0d rounds, %0d ARs at offsets %0d to %0d from the merge return, %0d of %0d window offsets hit, %0d from the merge return to 8 cycles after it, %0d SLVERR and %0d OKAY beats, %0d poisoned by the lost merge, %0d beats naming another line",
           name, race_variant_name(variant), ROUNDS, in_window, WINDOW_FIRST, WINDOW_LAST,
           WINDOW_LAST - WINDOW_FIRST + 1 - holes, WINDOW_LAST - WINDOW_FIRST + 1, race_reads,
           slverr_total, okay_total, forwarded, race_foreign);
  if (holes != 0)
    fail($sformatf("%s: no AR at offsets%s from the merge return, so the sweep missed its window",
                   name, hole_list));
  if (race_foreign != 0)
    fail($sformatf("%s: %0d OKAY beats carried another line's data", name, race_foreign));
  if ((variant == RACE_UNCORRECTABLE) && okay_total != 0)
    fail($sformatf("%s: %0d OKAY beats of uncorrectable lines", name, okay_total));
  if (variant == RACE_LOST) expected_poison = model.poison_used;
  race_capture = 0;
  wait_host_idle();
  check_backdoor();
endtask

// Line of the RD on the command port in this cycle, read at a falling edge before the monitor
// logs it at the next rising edge
function automatic bit race_port_rd(output line_t line);
  dram_loc_t loc;
  loc.rank = phy_cmd1_rank;
  loc.bank = phy_cmd1_bank;
  loc.row = phy_cmd1_row;
  loc.col = phy_cmd1_col;
  line = loc_to_line(loc);
  return phy_cmd1_valid && phy_cmd1_cmd == CMD_RD;
endfunction

// AR offsets of a swept line from its first RD. A line whose first RD follows one of its own ARs
// gives none, because that RD may belong to the read and not to the patrol.
function automatic void race_patrol_offsets(line_t line, longint unsigned from,
                                            ref int offsets[$]);
  longint unsigned c = u_mon.first_rd_after(line, from);
  offsets.delete();
  if (c == 0) return;
  race_offsets(line, from, c, offsets);
  foreach (offsets[i])
    if (offsets[i] < 0) begin
      offsets.delete();
      return;
    end
endfunction

// Offsets for a swept line's reads, those reached least so far first. Offsets already chosen
// for lines whose RD has not been seen, and reads planned but not yet handed over, count as
// reached. Ties go round the window from a start that moves with the line.
function automatic void race_patrol_aims(line_t line, int unsigned reads, int first, int last,
                                         longint unsigned from, ref line_t swept[$],
                                         ref longint unsigned seen_rd[line_t],
                                         ref int aims[line_t][$]);
  int unsigned score[int];
  int          chosen[$];
  foreach (swept[i]) begin
    int offsets[$];
    race_patrol_offsets(swept[i], from, offsets);
    foreach (offsets[j]) score[offsets[j]] = score.exists(offsets[j]) ? score[offsets[j]] + 1 : 1;
    if (aims.exists(swept[i]) && !seen_rd.exists(swept[i]))
      foreach (aims[swept[i]][j])
        score[aims[swept[i]][j]] = score.exists(aims[swept[i]][j]) ? score[aims[swept[i]][j]] + 1 : 1;
  end
  foreach (race_plan[i])
    if (seen_rd.exists(race_plan[i].line)) begin
      int offset = int'(race_plan[i].at - seen_rd[race_plan[i].line]);
      score[offset] = score.exists(offset) ? score[offset] + 1 : 1;
    end
  for (int unsigned s = 0; s < reads; s++) begin
    int          aim = first - 1;
    int unsigned best = '1;
    for (int step = 0; step <= last - first; step++) begin
      int          offset = first + (step + int'(line / 2)) % (last - first + 1);
      int unsigned hits = score.exists(offset) ? score[offset] : 0;
      bit          taken = 0;
      foreach (chosen[a]) if (chosen[a] == offset) taken = 1;
      if (!taken && hits < best) begin
        aim = offset;
        best = hits;
      end
    end
    chosen.push_back(aim);
  end
  aims[line] = chosen;
endfunction

// Case B. Every even line of 0 to 159 is made uncorrectable, and the patrol scrubs one line every
// PATROL_INTERVAL (20) cycles. Each even line gets three one-line reads at offsets from 0 to 41
// cycles after its patrol RD, chosen among the offsets reached least so far. Lines 0 to 127 all map
// to bank 0 of rank 0, so the patrol RDs follow tRC and row hits there and not the interval, and an
// AR aimed 20 cycles after the RD of the line before often lands 10 or more cycles off. We see the
// RD on the command port at the falling edge of its cycle, so an offset of 1 or more is placed from
// that cycle and lands exactly. An AR in the cycle of the RD must be handed over a cycle earlier,
// so offset 0 is aimed from the patrol RD of the odd line before, at the gap between the two RDs
// seen most often. A read that lands before the RD forwards from the scrub slot if the slot is
// already there, but one that is tagged before the scrub request takes its slot goes to DRAM and
// its RD can come first. A line with an AR before its first RD is therefore left out of the reach
// count. Each read either forwards from the scrub slot and takes the merge's status, or goes to
// DRAM, and is poisoned either way. The clean and correctable lines return their data.
task automatic test_patrol_forward_race(race_variant_e variant);
  localparam int unsigned LINES = 160;
  localparam int unsigned INTERVAL = 20;
  localparam int unsigned READS = 3;
  localparam int WINDOW_FIRST = 0;
  localparam int WINDOW_LAST = 41;
  localparam longint unsigned SWEEP_LIMIT = 5000;
  int unsigned     covered        [int];
  int unsigned     gaps           [int];
  int              aims           [line_t] [$];
  longint unsigned seen_rd        [line_t];
  line_t           swept          [$];
  longint unsigned patrol_rd      [$];
  int unsigned     in_window = 0;
  int unsigned     race_reads = 0;
  int unsigned     holes = 0;
  int unsigned     left_out = 0;
  int unsigned     slverr_total = 0;
  int unsigned     okay_total = 0;
  int unsigned     next_id = 0;
  longint unsigned enable_cycle;
  string           name = test_name;
  string           hole_list = "";
  bit              drained;

  watchdog_limit = 200_000;
  wr_quiet_start();
  set_ctrl_bit(CTRL_DEMAND_ENABLE, 0);
  race_calibrate(make_line(1, 30, 3990, 5));

  // Lines and faults
  for (int unsigned n = 0; n < LINES; n++) begin
    data_t data = random_data();
    write_line(8'h01, line_t'(n), data);
    race_data_of[line_t'(n)] = data;
  end
  wait_host_idle();
  for (int unsigned n = 0; n < LINES; n += 2) begin
    race_okay[line_t'(n)] = 0;
    race_slverr[line_t'(n)] = 0;
    case (variant)
      RACE_UNCORRECTABLE: begin
        corrupt_line(line_t'(n), race_symbol(0, 1) | race_symbol(1, 7));
        model.set_fault(line_t'(n), FAULT_UNCORRECTABLE);
      end
      RACE_CORRECTABLE: begin
        corrupt_line(line_t'(n), race_symbol(0, 1));
        model.set_fault(line_t'(n), FAULT_CORRECTABLE);
      end
      default: ;
    endcase
    if (n != 0) swept.push_back(line_t'(n));
  end
  u_sb.ar_log = 1;
  race_capture = 1;

  reg_write(REG_PATROL_INTERVAL, INTERVAL);
  enable_cycle = cycle;
  race_from = enable_cycle;
  set_ctrl_bit(CTRL_PATROL_ENABLE, 1);

  // Reads placed from the RDs on the command port
  while ((seen_rd.size() < LINES - 1 || race_plan.size() != 0) && !verdict_given) begin
    line_t line;
    @(negedge clk);
    if (cycle - enable_cycle > 100_000) begin
      fail($sformatf("%s: %0d of %0d patrol RDs seen within 100000 cycles", name, seen_rd.size(),
                     LINES - 1));
      break;
    end
    if (race_port_rd(line) && line != 0 && line < LINES && !seen_rd.exists(line)) begin
      seen_rd[line] = cycle;
      if (line % 2 == 0 && seen_rd.exists(line - 1)) begin
        int gap = int'(cycle - seen_rd[line - 1]);
        gaps[gap] = gaps.exists(gap) ? gaps[gap] + 1 : 1;
      end

      // Offset 0 from the odd line's RD
      if (line % 2 == 1 && line + 1 < LINES && !seen_rd.exists(line + 1)) begin
        int gap = INTERVAL;
        race_patrol_aims(line + 1, READS, WINDOW_FIRST, WINDOW_LAST, enable_cycle, swept, seen_rd,
                         aims);
        foreach (gaps[g]) if (gaps[g] > (gaps.exists(gap) ? gaps[gap] : 0)) gap = g;
        foreach (aims[line + 1][a])
          if (aims[line + 1][a] == 0) begin
            race_plan_add(cycle + longint'(gap), line + 1, 8'(next_id));
            next_id++;
          end
      end

      // Offsets from 1 on from the even line's own RD
      if (line % 2 == 0) begin
        if (!aims.exists(line))
          race_patrol_aims(line, READS, 1, WINDOW_LAST, enable_cycle, swept, seen_rd, aims);
        foreach (aims[line][a])
          if (aims[line][a] != 0) begin
            race_plan_add(cycle + longint'(aims[line][a]), line, 8'(next_id));
            next_id++;
          end
      end
    end
    race_issue_due();
  end
  race_drain(SWEEP_LIMIT, drained);
  set_ctrl_bit(CTRL_PATROL_ENABLE, 0);

  // Offsets from each even line's own patrol RD
  foreach (swept[i]) begin
    int offsets[$];
    patrol_rd.push_back(u_mon.first_rd_after(swept[i], enable_cycle));
    race_patrol_offsets(swept[i], enable_cycle, offsets);
    if (offsets.size() == 0) left_out++;
    foreach (offsets[j]) begin
      covered[offsets[j]] = covered.exists(offsets[j]) ? covered[offsets[j]] + 1 : 1;
      if (offsets[j] >= WINDOW_FIRST && offsets[j] <= WINDOW_LAST) in_window++;
      if (offsets[j] >= int'(rd_latency) && offsets[j] <= int'(rd_latency) + 12) race_reads++;
    end
    slverr_total += race_slverr[swept[i]];
    okay_total += race_okay[swept[i]];
  end
  if (!drained) begin
    string missing = race_unanswered(swept, patrol_rd);
    $display("RESULT %s (%s): %0d even lines swept, %0d ARs at offsets %0d to %0d from the patrol RD, %0d from the merge return to 12 cycles after it, reads unanswered %0d cycles after the sweep:%s",
             name, race_variant_name(variant), swept.size(), in_window, WINDOW_FIRST, WINDOW_LAST,
             race_reads, SWEEP_LIMIT, missing);
    fail($sformatf("%s: %0d reads unanswered %0d cycles after the sweep:%s", name,
                   model.outstanding_reads(), SWEEP_LIMIT, missing));
    return;
  end
  if (verdict_given) return;

  for (int o = WINDOW_FIRST; o <= WINDOW_LAST; o++)
    if (!covered.exists(o)) begin
      holes++;
      hole_list = {hole_list, $sformatf(" %0d", o)};
    end
  $display("RESULT %s (%s): %0d even lines swept, %0d ARs at offsets %0d to %0d from the patrol RD, %0d of %0d offsets hit, %0d lines left out for an AR before their first RD, %0d from the merge return to 12 cycles after it, %0d SLVERR and %0d OKAY beats, %0d beats naming another line",
           name, race_variant_name(variant), swept.size(), in_window, WINDOW_FIRST, WINDOW_LAST,
           WINDOW_LAST - WINDOW_FIRST + 1 - holes, WINDOW_LAST - WINDOW_FIRST + 1, left_out, race_reads,
           slverr_total, okay_total, race_foreign);
  if (holes != 0)
    fail($sformatf("%s: no AR at offsets%s from the patrol RD, so the sweep missed its window",
                   name, hole_list));
  if (race_foreign != 0)
    fail($sformatf("%s: %0d OKAY beats carried another line's data", name, race_foreign));
  if (variant == RACE_UNCORRECTABLE && okay_total != 0)
    fail($sformatf("%s: %0d OKAY beats of uncorrectable lines", name, okay_total));
  race_capture = 0;
  wait_host_idle();
  check_backdoor();
endtask
