// Reads of a line tagged at the two edges of a W beat's forward hold

typedef struct {
  data_t      data;
  logic [1:0] resp;
} tag_beat_t;

bit              tag_log = 0;
longint unsigned tag_ar_cycle[logic [7:0]];
tag_beat_t       tag_beats[logic [7:0]][$];

always @(posedge clk) begin
  if (tag_log && s_axi_arvalid && s_axi_arready) tag_ar_cycle[s_axi_arid] = cycle;
  if (tag_log && s_axi_rvalid && s_axi_rready)
    tag_beats[s_axi_rid].push_back('{s_axi_rdata, s_axi_rresp});
end

// Cycle of the k-th accepted beat to a line since a point in the hold log, or 0
function automatic bit tag_w_hold(line_t line, int unsigned from, int unsigned k,
                                  output longint unsigned present, output longint unsigned accept);
  int unsigned seen = 0;
  for (int unsigned i = from; i < u_sb.w_holds.size(); i++)
    if (u_sb.w_holds[i].line == line) begin
      if (seen == k) begin
        present = u_sb.w_holds[i].present;
        accept  = u_sb.w_holds[i].accept;
        return 1;
      end
      seen++;
    end
  return 0;
endfunction

task automatic tag_wait_until(longint unsigned at);
  while (cycle < at) @(posedge clk);
endtask

// One trial places a read R2 of L and a second write B to L around the forward hold of B.
//
// L first holds D0 in the DRAM. A partial write W1 to L then waits for its merge read, and a
// read R1 of L forwards from W1's slot, so W1's WR is not eligible and R1's copy waits for the
// merge. The merge RD at the PHY in cycle r is the anchor: the merge data and R1's copy follow
// it at fixed offsets in an otherwise idle controller, so the first cycle z in which R1's
// forward count reads zero is r + K. K is measured on calibration trials as B's accept cycle
// less r, with B presented early and held, because B is accepted in the first cycle the count
// reads zero. A burst of len lines ending at L is first tagged at L in cycle a + len, where a
// is its AR handshake, so a read with a + len past B's first held cycle p is tagged after the
// hold started and must return B.
//
// The hold-start case is a read of L tagged in p itself. With a + len = p, a read that returns
// the data without B can only have been tagged in p, because from p + 1 until the cycle
// after the hold no read of L is tagged, and a later tag sees B.
//
// The count-zero case is a read of L in the split stage in z, so tagged in z - 1, with B
// presented in z - 1 or z. With a + len = z - 1, a read without B and a hold of B past z show
// exactly that: the hold past z can only come from a read of L in the split stage in z.
task automatic test_tag_block(bit count_zero);
  localparam int unsigned CALIBRATION = 4;
  localparam int unsigned TRIALS = 96;
  string           name = count_zero ? "tag_block_count_zero" : "tag_block_hold_start";
  int              settle[$];
  int              anchor_k = 0;
  int              ar_lag = 1;
  int              w_lag = 2;
  int unsigned     trials = 0;
  int unsigned     hits = 0;
  int unsigned     hits_held = 0;
  int unsigned     held = 0;
  int unsigned     checked_new = 0;
  int unsigned     skipped = 0;
  int unsigned     near[int];

  watchdog_limit = 600_000;
  start();
  wait_recovered();
  tag_log = 1;
  u_sb.clear_w_holds();
  u_sb.w_hold_log = 1;

  for (int unsigned t = 0; t < CALIBRATION + TRIALS && !verdict_given; t++) begin
    bit              calibrating = (t < CALIBRATION);
    int unsigned     sweep = t - CALIBRATION;
    int unsigned     len = (!count_zero && sweep % 8 >= 6) ? 2 : 1;
    line_t           line = make_line(t % 2, (7 * t + 2) % BANKS_PER_RANK, 50000 + t, 8 + t % 48);
    logic      [7:0] id_r1 = 8'h04 | 8'((t % 32) << 3);
    logic      [7:0] id_r2 = 8'h05 | 8'((t % 32) << 3);
    data_t           base = random_data();
    data_t           first = random_data();
    data_t           second = random_data();
    strb_t           first_strb = random_strb();
    strb_t           second_strb = (t % 3 == 0) ? STRB_FULL : random_strb();
    data_t           old_data;
    data_t           new_data;
    int unsigned     from = u_sb.w_holds.size();
    longint unsigned begin_cycle = cycle;
    longint unsigned present;
    longint unsigned accept;
    longint unsigned w1_present;
    longint unsigned w1_accept;
    longint unsigned merge_rd = 0;
    longint unsigned zero_cycle;
    longint unsigned b_call;
    longint unsigned r_call;
    longint unsigned a2;
    longint unsigned earliest;
    longint unsigned wr;
    int              r_offset;
    int              b_offset;
    tag_beat_t       r2_beat;
    bit              accepted;
    int unsigned     reads_at_accept = 0;

    if (first_strb == STRB_FULL || first_strb == '0) first_strb = 64'h0000_0000_FFFF_FFFF;
    old_data = (base & ~strb_to_bits(first_strb)) | (first & strb_to_bits(first_strb));
    new_data = (old_data & ~strb_to_bits(second_strb)) | (second & strb_to_bits(second_strb));
    tag_ar_cycle.delete(id_r1);
    tag_ar_cycle.delete(id_r2);
    tag_beats.delete(id_r1);
    tag_beats.delete(id_r2);

    // D0 in the DRAM, so that W1's slot frees and W1 takes a slot of its own
    write_line(8'h07, line, base);
    while (u_mon.writes_of(line) == 0 && cycle - begin_cycle < 4000) @(posedge clk);
    wait_cycles(4);

    // W1 and R1, then the merge RD
    write_line(8'h07, line, first, first_strb);
    do begin
      @(posedge clk);
      accepted = tag_w_hold(line, from, 1, w1_present, w1_accept);
    end while (!accepted && cycle - begin_cycle < 6000);
    read_line(id_r1, line);
    while (merge_rd == 0 && cycle - begin_cycle < 8000) begin
      @(posedge clk);
      merge_rd = u_mon.first_rd_after(line, w1_accept);
    end
    if (merge_rd == 0) begin
      fail($sformatf("%s: trial %0d saw no merge RD of line 0x%07h", name, t, line));
      break;
    end

    // B and R2 at their offsets from the anchor. Calibration presents B early and keeps R2
    // until B is accepted.
    zero_cycle = merge_rd + longint'(anchor_k);
    if (calibrating) begin
      b_offset = 8;
      r_offset = 0;
      b_call   = merge_rd + longint'(b_offset - w_lag);
    end else if (count_zero) begin
      // B in z - 1 or z, R2's earliest tag from z - 3 to z
      b_offset = int'(anchor_k) - 1 + int'(sweep % 2);
      r_offset = int'(anchor_k) - 3 + int'((sweep / 2) % 4);
      b_call   = merge_rd + longint'(b_offset - w_lag);
    end else begin
      // B a few cycles into R1's wait, R2's earliest tag from p - 2 to p + 1
      b_offset = 8 + int'(sweep % 3);
      r_offset = b_offset - 2 + int'((sweep / 3) % 4);
      b_call   = merge_rd + longint'(b_offset - w_lag);
    end
    r_call = merge_rd + longint'(r_offset - ar_lag - int'(len));
    if (calibrating) begin
      tag_wait_until(b_call);
      b_call = cycle;
      write_line(8'h07, line, second, second_strb);
      while (!tag_w_hold(line, from, 2, present, accept) && cycle - begin_cycle < 10_000)
        @(posedge clk);
      reads_at_accept = u_mon.reads_of(line);
      wait_cycles(3);
      r_call = cycle;
      u_axi.read(id_r2, line_addr(line - line_t'(len - 1)), 8'(len - 1));
    end else if (b_call <= r_call) begin
      tag_wait_until(b_call);
      b_call = cycle;
      write_line(8'h07, line, second, second_strb);
      tag_wait_until(r_call);
      r_call = cycle;
      u_axi.read(id_r2, line_addr(line - line_t'(len - 1)), 8'(len - 1));
    end else begin
      tag_wait_until(r_call);
      r_call = cycle;
      u_axi.read(id_r2, line_addr(line - line_t'(len - 1)), 8'(len - 1));
      tag_wait_until(b_call);
      b_call = cycle;
      write_line(8'h07, line, second, second_strb);
    end

    while ((tag_beats[id_r2].size() < len || tag_beats[id_r1].size() < 1 ||
            !tag_w_hold(line, from, 2, present, accept)) && cycle - begin_cycle < 12_000)
      @(posedge clk);
    if (!tag_w_hold(line, from, 2, present, accept) || tag_beats[id_r2].size() < len ||
        !tag_ar_cycle.exists(id_r2)) begin
      fail($sformatf("%s: trial %0d did not complete in 12000 cycles", name, t));
      break;
    end
    wait_host_idle();
    a2 = tag_ar_cycle[id_r2];
    earliest = a2 + longint'(len);
    r2_beat = tag_beats[id_r2][len-1];
    ar_lag = int'(a2 - r_call);
    w_lag = int'(present - b_call);
    trials++;

    // Calibration: B held on R1's count alone
    if (calibrating) begin
      if (accept <= present || reads_at_accept != 1)
        fail($sformatf(
             "%s: calibration trial %0d found B unheld or L read from the DRAM (B presented %0d, accepted %0d, merge RD %0d, %0d RDs of L)",
             name,
             t,
             present,
             accept,
             merge_rd,
             reads_at_accept
             ));
      settle.push_back(int'(accept - merge_rd));
      if (t == CALIBRATION - 1) begin
        foreach (settle[i])
        if (settle[i] != settle[0])
          fail($sformatf("%s: the count-zero cycle is not reproducible (%0d and %0d cycles after the merge RD)",
                         name, settle[0], settle[i]));
        anchor_k = settle[0];
        $display("%s: R1's count reads zero %0d cycles after the merge RD, AR lag %0d, W lag %0d",
                 name, anchor_k, ar_lag, w_lag);
      end
      continue;
    end

    // Only L's merge read goes to the DRAM, and the slot's WR waits for B
    wr = u_mon.first_wr_after(line, w1_accept);
    if (u_mon.reads_of(line) != 1 || (wr != 0 && wr < accept)) begin
      skipped++;
      continue;
    end
    if (tag_beats[id_r1][0].resp != RESP_OKAY || tag_beats[id_r1][0].data != old_data)
      fail($sformatf("%s: trial %0d, R1 of line 0x%07h returned resp %0d, bytes 0x%016h differ from W1 over D0",
                     name, t, line, tag_beats[id_r1][0].resp,
                     model.byte_diff(tag_beats[id_r1][0].data, old_data)));
    if (accept > present) begin
      int key = count_zero ? int'(earliest) - int'(zero_cycle) : int'(earliest) - int'(present);
      held++;
      near[key] = near.exists(key) ? near[key] + 1 : 1;

      // A read first tagged after B's first held cycle waits for the hold and must see B
      if (earliest > present) begin
        checked_new++;
        if (r2_beat.resp != RESP_OKAY || r2_beat.data != new_data)
          fail($sformatf(
               "%s: trial %0d, read of line 0x%07h accepted in cycle %0d, first taggable in %0d, after the W beat to it was first held in %0d (accepted %0d), returned resp %0d without that write (bytes 0x%016h differ)",
               name,
               t,
               line,
               a2,
               earliest,
               present,
               accept,
               r2_beat.resp,
               model.byte_diff(
                   r2_beat.data, new_data
               )
               ));
      end
    end
    if (r2_beat.resp == RESP_OKAY && r2_beat.data == old_data && accept > present) begin
      if (!count_zero && earliest == present) hits++;
      if (count_zero && earliest + 1 == zero_cycle && present + 1 >= zero_cycle &&
          present <= zero_cycle && accept > zero_cycle) begin
        hits++;
        if (present + 1 == zero_cycle) hits_held++;
      end
    end
  end
  tag_log = 0;
  u_sb.w_hold_log = 0;
  wait_quiet(100_000);
  wait_host_idle();
  check_backdoor();

  begin
    string histogram = "";
    string reference = "B's first held cycle";
    string case_text = "a read of L tagged in the first cycle of the hold";
    if (count_zero) begin
      reference = "the cycle R1's count reads zero";
      case_text = "a read of L in the split stage as the count reaches zero";
    end
    foreach (near[k]) histogram = {histogram, $sformatf(" %0d:%0d", k, near[k])};
    $display("RESULT %s: %0d trials after %0d calibration trials, %0d with B held, %0d skipped (a RD of L other than the merge, or a WR of L during the hold), %0d reads first taggable after B's first held cycle checked for B, %0d hits of the case",
             name, trials - CALIBRATION, CALIBRATION, held, skipped, checked_new, hits);
    if (count_zero)
      $display("RESULT %s: %0d of the hits with B already held in the read's tag cycle, %0d with B first presented as the count reads zero",
               name, hits_held, hits - hits_held);
    $display("RESULT %s: L's earliest tag less %s, per held trial (offset:trials):%s", name,
             reference, histogram);
    if (hits == 0) fail($sformatf("%s: no trial reached its case (%s)", name, case_text));
  end
endtask
