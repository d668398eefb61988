// Timing unit types and phase arithmetic
package oxl_timing_pkg;
  import oxl_pkg::*;

  // Widest timing constant in nCK (tRFC field)
  localparam int unsigned T_W = 12;

  // Legal-phase mask. Bits 0 to 3 say whether a command may go at that phase
  // of the cycle being decided. Bit 4 says whether it may go at phase 3 of
  // the cycle after, which is what the bank readiness toward the scheduler
  // reports.
  localparam int unsigned MASK_W = 5;
  localparam int unsigned MASK_AHEAD = 4;
  typedef logic [MASK_W-1:0] ph_mask_t;

  localparam ph_mask_t MASK_ALL = '1;

  typedef logic [T_W-1:0] tval_t;

  // Top prio bits that outrank the column phase: urgent maintenance and the
  // blacklist in the scheduler's encoding
  localparam int unsigned PRIO_CLASS_W = 2;



  // What one broadcast command does to one class of counter
  typedef struct packed {
    logic     valid;
    ph_mask_t mask;
    tval_t    offset;
  } effect_t;


  // A command at phase p of cycle k with separation t allows phase q of
  // cycle k+1 when p + t <= q + 4, and phase 3 of cycle k+2 when
  // p + t <= 11.
  function automatic ph_mask_t issue_mask(input tval_t t, input logic [PHASE_W-1:0] p);
    logic fits_nibble;
    fits_nibble = (t >> 4) == '0;
    for (int q = 0; q < NCK_PER_CYCLE; q++) begin
      issue_mask[q] = fits_nibble && {1'b0, t[3:0]} <= 5'(q + NCK_PER_CYCLE) - 5'(p);
    end
    issue_mask[MASK_AHEAD] = fits_nibble && {1'b0, t[3:0]} <= 5'(3 * NCK_PER_CYCLE - 1) - 5'(p);
  endfunction

  // Counter value for cycle k+1 after a command at phase p of cycle k. The
  // counter is read in cycle k+1 for the cycle after it, so the reference
  // point is eight nCK after the start of cycle k.
  function automatic tval_t issue_offset(input tval_t t, input logic [PHASE_W-1:0] p);
    logic [T_W:0] need;
    need = {1'b0, t} + {{(T_W - 1) {1'b0}}, p};
    if (need > (T_W + 1)'(2 * NCK_PER_CYCLE)) begin
      issue_offset = T_W'(need - (T_W + 1)'(2 * NCK_PER_CYCLE));
    end else begin
      issue_offset = '0;
    end
  endfunction

  // Effects of one separation for a command at each phase. The rows are
  // registered from the timing set, so a broadcast only picks one by phase.
  typedef effect_t [NCK_PER_CYCLE-1:0] effect_row_t;

  function automatic effect_row_t effect_row(input tval_t t);
    for (int p = 0; p < NCK_PER_CYCLE; p++) begin
      effect_row[p].valid  = 1'b1;
      effect_row[p].mask   = issue_mask(t, PHASE_W'(p));
      effect_row[p].offset = issue_offset(t, PHASE_W'(p));
    end
  endfunction

  function automatic effect_t pick_effect(input logic valid, input effect_row_t row,
                                          input logic [PHASE_W-1:0] p);
    pick_effect = row[p];
    pick_effect.valid = valid;
  endfunction

  // Separations derived from the active timing set
  typedef struct packed {
    tval_t rcd;
    tval_t rp;
    tval_t ras;
    tval_t act_act;
    tval_t act_ref;
    tval_t rtp;
    tval_t rtp_rp;
    tval_t wr_pre;
    tval_t wr_aprd;
    tval_t wr_rp;
    tval_t rrd_s;
    tval_t rrd_l;
    tval_t faw;
    tval_t ccd_s;
    tval_t ccd_l;
    tval_t other_rank;
    tval_t rd_wr;
    tval_t rd_wr_other;
    tval_t wr_rd_s;
    tval_t wr_rd_l;
    tval_t wr_rd_other;
    tval_t rd_busy;
    tval_t wr_busy;
    tval_t rfc;
    tval_t rfcsb;
    tval_t rfm;
    tval_t drfm;
  } tconst_t;

  // The same separations as effect rows, registered
  typedef struct packed {
    effect_row_t rcd;
    effect_row_t rp;
    effect_row_t ras;
    effect_row_t act_act;
    effect_row_t act_ref;
    effect_row_t rtp;
    effect_row_t rtp_rp;
    effect_row_t wr_pre;
    effect_row_t wr_aprd;
    effect_row_t wr_rp;
    effect_row_t rrd_s;
    effect_row_t rrd_l;
    effect_row_t faw;
    effect_row_t ccd_s;
    effect_row_t ccd_l;
    effect_row_t other_rank;
    effect_row_t rd_wr;
    effect_row_t rd_wr_other;
    effect_row_t wr_rd_s;
    effect_row_t wr_rd_l;
    effect_row_t wr_rd_other;
    effect_row_t rd_busy;
    effect_row_t wr_busy;
    effect_row_t rfc;
    effect_row_t rfcsb;
    effect_row_t rfm;
    effect_row_t drfm;
  } ttable_t;

  function automatic ttable_t make_table(input tconst_t c);
    make_table.rcd = effect_row(c.rcd);
    make_table.rp = effect_row(c.rp);
    make_table.ras = effect_row(c.ras);
    make_table.act_act = effect_row(c.act_act);
    make_table.act_ref = effect_row(c.act_ref);
    make_table.rtp = effect_row(c.rtp);
    make_table.rtp_rp = effect_row(c.rtp_rp);
    make_table.wr_pre = effect_row(c.wr_pre);
    make_table.wr_aprd = effect_row(c.wr_aprd);
    make_table.wr_rp = effect_row(c.wr_rp);
    make_table.rrd_s = effect_row(c.rrd_s);
    make_table.rrd_l = effect_row(c.rrd_l);
    make_table.faw = effect_row(c.faw);
    make_table.ccd_s = effect_row(c.ccd_s);
    make_table.ccd_l = effect_row(c.ccd_l);
    make_table.other_rank = effect_row(c.other_rank);
    make_table.rd_wr = effect_row(c.rd_wr);
    make_table.rd_wr_other = effect_row(c.rd_wr_other);
    make_table.wr_rd_s = effect_row(c.wr_rd_s);
    make_table.wr_rd_l = effect_row(c.wr_rd_l);
    make_table.wr_rd_other = effect_row(c.wr_rd_other);
    make_table.rd_busy = effect_row(c.rd_busy);
    make_table.wr_busy = effect_row(c.wr_busy);
    make_table.rfc = effect_row(c.rfc);
    make_table.rfcsb = effect_row(c.rfcsb);
    make_table.rfm = effect_row(c.rfm);
    make_table.drfm = effect_row(c.drfm);
  endfunction

  // Mask of a counter that is measured from the start of the decided cycle
  function automatic ph_mask_t count_mask(input tval_t count);
    for (int q = 0; q < NCK_PER_CYCLE; q++) begin
      count_mask[q] = count <= T_W'(q);
    end
    count_mask[MASK_AHEAD] = count <= T_W'(2 * NCK_PER_CYCLE - 1);
  endfunction

  // Earliest legal phase of a mask
  function automatic logic [PHASE_W-1:0] first_phase(input logic [NCK_PER_CYCLE-1:0] m);
    first_phase = '0;
    for (int q = NCK_PER_CYCLE - 1; q >= 0; q--) begin
      if (m[q]) first_phase = PHASE_W'(q);
    end
  endfunction

  function automatic tval_t tmax(input tval_t a, input tval_t b);
    return (a > b) ? a : b;
  endfunction

  // a + b - c, floored at zero
  function automatic tval_t tsum_floor(input tval_t a, input tval_t b, input tval_t c);
    logic [T_W+1:0] sum;
    sum = {2'b0, a} + {2'b0, b};
    return (sum > {2'b0, c}) ? T_W'(sum - {2'b0, c}) : '0;
  endfunction

endpackage
