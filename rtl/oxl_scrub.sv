// Scrub, error records and device marking
//
// We turn the host's line reports and error events into error records,
// counters and interrupt events, feed the per-device buckets that mark a
// failing device, and issue scrub lines to the host. Demand scrub lines (AXI
// reads with corrections outside the marked device) go ahead of the patrol,
// which walks every line at the programmed interval.
module oxl_scrub
  import oxl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          oxl_scrub_if.scrub scrub,
          oxl_ecc_if.scrub   mark,
          oxl_cfg_if.scrub   cfg
);

  localparam int unsigned REC_SOURCES = 5;
  localparam int unsigned REC_DEPTH = 16;
  localparam int unsigned REC_PTR_W = $clog2(REC_DEPTH) + 1;
  // Record write order within a cycle
  localparam int unsigned REC_FROM_REPORT = 0;
  localparam int unsigned REC_FROM_EVENT = 1;
  localparam int unsigned REC_FROM_MARKED = 3;
  localparam int unsigned REC_FROM_SECOND = 4;

  localparam int unsigned DEMAND_DEPTH = 8;
  localparam int unsigned DEMAND_PTR_W = $clog2(DEMAND_DEPTH) + 1;
  localparam int unsigned DEMAND_INDEX_W = DEMAND_PTR_W - 1;

  typedef logic [15:0] count_t;

  function automatic count_t saturating_add(input count_t count, input logic [1:0] increment);
    logic [16:0] sum;
    sum = {1'b0, count} + 17'(increment);
    return sum[16] ? '1 : sum[15:0];
  endfunction

  function automatic logic [IRQ_W-1:0] irq_of_kind(input ev_kind_e kind);
    logic [IRQ_W-1:0] bits;
    bits = '0;
    case (kind)
      EV_AXI_SLVERR:   bits[IRQ_AXI_SLVERR] = 1'b1;
      EV_AXI_DECERR:   bits[IRQ_AXI_DECERR] = 1'b1;
      EV_CORRECTED:    bits[IRQ_CORRECTED] = 1'b1;
      EV_UNCORR_READ:  bits[IRQ_UNCORR_READ] = 1'b1;
      EV_UNCORR_MERGE: bits[IRQ_MERGE_FAIL] = 1'b1;
      EV_UNCORR_SCRUB: bits[IRQ_SCRUB_FAIL] = 1'b1;
      EV_PHY_STRAY:    bits[IRQ_PHY_ERR] = 1'b1;
      EV_PHY_LOST:     bits[IRQ_PHY_ERR] = 1'b1;
      EV_SECOND_DEV:   bits[IRQ_SECOND_DEV] = 1'b1;
      EV_DEV_MARKED:   bits[IRQ_DEV_MARKED] = 1'b1;
      EV_NONE:         bits = '0;
      default:         bits = '0;
    endcase
    return bits;
  endfunction

  // Line report decode
  line_report_t                          rep;
  logic                                  rep_corrected;
  logic                                  rep_poisoned;
  logic         [DEVICES-1:0]            rep_mark_bit;
  logic                                  rep_in_mark;
  logic                                  rep_poisoned_marked;
  logic         [  RANKS-1:0]            mark_valid;
  logic         [  RANKS-1:0][DEV_W-1:0] mark_dev;

  assign rep                 = scrub.rep;
  assign rep_corrected       = scrub.rep_valid && !rep.lost && (rep.status == LS_CORRECTED);
  assign rep_poisoned        = scrub.rep_valid && !rep.lost && (rep.status == LS_POISONED);

  // Lines are judged against the mark they were decoded with, which can
  // differ from the rank's mark by now when a mark changed under reads in
  // flight.
  assign rep_mark_bit        = DEVICES'(1) << rep.mark_dev;
  assign rep_in_mark         = rep.marked && ((rep.dev_mask & ~rep_mark_bit) == '0);
  assign rep_poisoned_marked = rep_poisoned && rep.marked;

  // Scrub write-backs are counted with the host's cancel rule, so a scrub line
  // corrected only in the marked device is not counted.
  logic scrub_write;
  logic demand_request;

  assign scrub_write = rep_corrected && (rep.src == SRC_SCRUB) && !rep_in_mark;
  assign demand_request = rep_corrected && (rep.src == SRC_AXI_READ) && !rep_in_mark &&
      cfg.cfg.demand_enable;

  // Record sources
  logic        [REC_SOURCES-1:0] rec_valid;
  err_record_t [REC_SOURCES-1:0] rec;
  logic                          marked_valid;
  err_record_t                   marked_rec;
  logic                          second_valid;
  err_record_t                   second_rec;

  // Uncorrectable merges are recorded from the report, which also covers a
  // merge whose strobes filled meanwhile. The host's UNCORR_MERGE event is
  // then ignored so that no line is recorded twice.
  ev_kind_e                      rep_kind;

  always_comb begin
    case (rep.src)
      SRC_SCRUB: rep_kind = EV_UNCORR_SCRUB;
      SRC_MERGE: rep_kind = EV_UNCORR_MERGE;
      default:   rep_kind = EV_UNCORR_READ;
    endcase
    if (rep_corrected) begin
      rep_kind = EV_CORRECTED;
    end
  end

  always_comb begin
    rec_valid[REC_FROM_REPORT]    = rep_corrected || rep_poisoned;
    rec[REC_FROM_REPORT].kind     = rep_kind;
    rec[REC_FROM_REPORT].addr     = line_to_addr(rep.line);
    rec[REC_FROM_REPORT].rank     = rep.rank;
    rec[REC_FROM_REPORT].dev_mask = rep.dev_mask;

    for (int port = 0; port < 2; port++) begin
      rec_valid[REC_FROM_EVENT+port] = scrub.ev_valid[port] &&
          !(scrub.ev[port].kind inside {EV_NONE, EV_UNCORR_MERGE});
      rec[REC_FROM_EVENT+port] = scrub.ev[port];
    end

    rec_valid[REC_FROM_MARKED] = marked_valid;
    rec[REC_FROM_MARKED] = marked_rec;
    rec_valid[REC_FROM_SECOND] = second_valid;
    rec[REC_FROM_SECOND] = second_rec;
  end

  // Record FIFO
  logic                        rec_head_valid;
  err_record_t                 rec_head;
  logic                        rec_overflow;
  count_t                      rec_drop_count;
  logic                        rec_drop;
  logic        [REC_PTR_W-1:0] rec_used;

  oxl_scrub_rec #(
      .SOURCES(REC_SOURCES),
      .DEPTH  (REC_DEPTH)
  ) u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (rec_valid),
      .wr_rec    (rec),
      .pop       (cfg.pulse.rec_pop),
      .cnt_clear (cfg.pulse.cnt_clear),
      .head_valid(rec_head_valid),
      .head      (rec_head),
      .overflow  (rec_overflow),
      .drop_count(rec_drop_count),
      .drop_event(rec_drop),
      .used      (rec_used)
  );

  // Buckets and marking
  oxl_scrub_bucket u_bucket (
      .clk             (clk),
      .rst_n           (rst_n),
      .hit_valid       (rep_corrected),
      .poison_valid    (rep_poisoned_marked),
      .hit_rank        (rep.rank),
      .hit_dev_mask    (rep.dev_mask),
      .hit_line        (rep.line),
      .threshold       (cfg.cfg.bucket_threshold),
      .leak_interval   (cfg.cfg.bucket_leak),
      .auto_mark_enable(cfg.cfg.auto_mark_enable),
      .sw_mark_set     (cfg.pulse.mark_set),
      .sw_mark_clear   (cfg.pulse.mark_clear),
      .sw_mark_rank    (cfg.pulse.mark_rank),
      .sw_mark_dev     (cfg.pulse.mark_dev),
      .mark_valid      (mark_valid),
      .mark_dev        (mark_dev),
      .marked_valid    (marked_valid),
      .marked_rec      (marked_rec),
      .second_valid    (second_valid),
      .second_rec      (second_rec)
  );

  assign mark.mark_valid = mark_valid;
  assign mark.mark_dev   = mark_dev;

  // Interrupt events
  logic [IRQ_W-1:0] irq_events;

  always_comb begin
    irq_events = '0;
    for (int source = 0; source < REC_SOURCES; source++) begin
      if (rec_valid[source]) begin
        irq_events = irq_events | irq_of_kind(rec[source].kind);
      end
    end
    irq_events[IRQ_REC_OVERFLOW] = rec_drop;
  end

  // Event counts
  logic [1:0] axi_err_events;
  logic [1:0] phy_err_events;

  always_comb begin
    axi_err_events = '0;
    phy_err_events = '0;
    for (int port = 0; port < 2; port++) begin
      if (scrub.ev_valid[port]) begin
        if (scrub.ev[port].kind inside {EV_AXI_SLVERR, EV_AXI_DECERR}) begin
          axi_err_events = axi_err_events + 1'b1;
        end
        if (scrub.ev[port].kind inside {EV_PHY_STRAY, EV_PHY_LOST}) begin
          phy_err_events = phy_err_events + 1'b1;
        end
      end
    end
  end

  // Demand queue
  logic [ LINE_ADDR_W-1:0] demand_line_q[DEMAND_DEPTH];
  logic [DEMAND_PTR_W-1:0] demand_wr_q;
  logic [DEMAND_PTR_W-1:0] demand_rd_q;
  logic [DEMAND_PTR_W-1:0] demand_used;
  logic                    demand_full;
  logic                    demand_push;
  logic                    demand_drop;
  logic                    demand_pop;

  assign demand_used = demand_wr_q - demand_rd_q;
  assign demand_full = (demand_used == DEMAND_PTR_W'(DEMAND_DEPTH));
  assign demand_push = demand_request && !demand_full;
  assign demand_drop = demand_request && demand_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demand_wr_q <= '0;
      demand_rd_q <= '0;
    end else begin
      if (demand_push) begin
        demand_wr_q <= demand_wr_q + 1'b1;
      end
      if (demand_pop) begin
        demand_rd_q <= demand_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (demand_push) begin
      demand_line_q[demand_wr_q[DEMAND_INDEX_W-1:0]] <= rep.line;
    end
  end

  // Patrol timer
  logic [           23:0] patrol_timer_q;
  logic                   patrol_due_q;
  logic [LINE_ADDR_W-1:0] patrol_line_q;
  logic                   patrol_expire;
  logic                   patrol_take;

  assign patrol_expire = cfg.cfg.patrol_enable && (patrol_timer_q >= cfg.cfg.patrol_interval);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_timer_q <= 24'd1;
      patrol_due_q   <= 1'b0;
      patrol_line_q  <= '0;
    end else begin
      if (!cfg.cfg.patrol_enable || patrol_expire) begin
        patrol_timer_q <= 24'd1;
      end else begin
        patrol_timer_q <= patrol_timer_q + 1'b1;
      end

      if (!cfg.cfg.patrol_enable) begin
        patrol_due_q <= 1'b0;
      end else if (patrol_expire) begin
        patrol_due_q <= 1'b1;
      end else if (patrol_take) begin
        patrol_due_q <= 1'b0;
      end

      if (patrol_take) begin
        patrol_line_q <= patrol_line_q + 1'b1;
      end
    end
  end

  // Scrub request, demand ahead of patrol
  //
  // The host's ready is late in the cycle, so it only moves the staged line
  // into the offer register. The stage is refilled from flops alone while it
  // is empty. The host takes a scrub line at most every other cycle, so the
  // extra register costs no throughput.
  logic                   stage_valid_q;
  logic [LINE_ADDR_W-1:0] stage_line_q;
  logic                   sreq_valid_q;
  logic [LINE_ADDR_W-1:0] sreq_line_q;
  logic                   offer_load;

  assign offer_load  = !sreq_valid_q || scrub.sreq_ready;
  assign demand_pop  = !stage_valid_q && (demand_used != '0);
  assign patrol_take = !stage_valid_q && (demand_used == '0) && patrol_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_line_q  <= '0;
    end else if (!stage_valid_q) begin
      stage_valid_q <= demand_pop || patrol_take;
      stage_line_q  <= demand_pop ? demand_line_q[demand_rd_q[DEMAND_INDEX_W-1:0]] : patrol_line_q;
    end else if (offer_load) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sreq_valid_q <= 1'b0;
      sreq_line_q  <= '0;
    end else if (offer_load) begin
      sreq_valid_q <= stage_valid_q;
      if (stage_valid_q) sreq_line_q <= stage_line_q;
    end
  end

  assign scrub.sreq_valid = sreq_valid_q;
  assign scrub.sreq_line  = sreq_line_q;

  // Counters
  count_t corrected_count_q;
  count_t uncorr_count_q;
  count_t axi_err_count_q;
  count_t phy_err_count_q;
  count_t demand_drop_count_q;
  count_t scrub_write_count_q;

  // A clear restarts every counter from the events of its own cycle.
  count_t corrected_base;
  count_t uncorr_base;
  count_t axi_err_base;
  count_t phy_err_base;
  count_t demand_drop_base;
  count_t scrub_write_base;

  always_comb begin
    corrected_base   = cfg.pulse.cnt_clear ? '0 : corrected_count_q;
    uncorr_base      = cfg.pulse.cnt_clear ? '0 : uncorr_count_q;
    axi_err_base     = cfg.pulse.cnt_clear ? '0 : axi_err_count_q;
    phy_err_base     = cfg.pulse.cnt_clear ? '0 : phy_err_count_q;
    demand_drop_base = cfg.pulse.cnt_clear ? '0 : demand_drop_count_q;
    scrub_write_base = cfg.pulse.cnt_clear ? '0 : scrub_write_count_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_count_q   <= '0;
      uncorr_count_q      <= '0;
      axi_err_count_q     <= '0;
      phy_err_count_q     <= '0;
      demand_drop_count_q <= '0;
      scrub_write_count_q <= '0;
    end else begin
      corrected_count_q   <= saturating_add(corrected_base, {1'b0, rep_corrected});
      uncorr_count_q      <= saturating_add(uncorr_base, {1'b0, rep_poisoned});
      axi_err_count_q     <= saturating_add(axi_err_base, axi_err_events);
      phy_err_count_q     <= saturating_add(phy_err_base, phy_err_events);
      demand_drop_count_q <= saturating_add(demand_drop_base, {1'b0, demand_drop});
      scrub_write_count_q <= saturating_add(scrub_write_base, {1'b0, scrub_write});
    end
  end

  // Status toward the register file
  assign cfg.scrub_st.rec_valid         = rec_head_valid;
  assign cfg.scrub_st.rec               = rec_head;
  assign cfg.scrub_st.rec_overflow      = rec_overflow;
  assign cfg.scrub_st.rec_drop_count    = rec_drop_count;
  assign cfg.scrub_st.corrected_count   = corrected_count_q;
  assign cfg.scrub_st.uncorr_count      = uncorr_count_q;
  assign cfg.scrub_st.axi_err_count     = axi_err_count_q;
  assign cfg.scrub_st.phy_err_count     = phy_err_count_q;
  assign cfg.scrub_st.demand_drop_count = demand_drop_count_q;
  assign cfg.scrub_st.scrub_write_count = scrub_write_count_q;
  assign cfg.scrub_st.mark_valid        = mark_valid;
  assign cfg.scrub_st.mark_dev_r0       = mark_dev[0];
  assign cfg.scrub_st.mark_dev_r1       = mark_dev[1];
  assign cfg.scrub_st.patrol_line       = patrol_line_q;
  assign cfg.scrub_st.irq_events        = irq_events;

  logic unused_cfg;
  assign unused_cfg = ^{rec_used, cfg.pulse.seed_a_load, cfg.pulse.seed_b_load};

endmodule
