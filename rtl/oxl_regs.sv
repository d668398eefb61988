// APB register file
//
// A zero-wait-state APB4 slave holds the static configuration, the shadow and
// active timing sets, the interrupt status and enable, and reads the units'
// status and counters. Writing COMMIT raises commit_req until the scheduler
// reports quiet, and the shadow set is copied to the active set in that cycle.
// Strobes toward the units are registered, so they arrive one cycle after the
// APB access phase together with any register value written in it.
module oxl_regs
  import oxl_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic           [APB_ADDR_W-1:0] paddr,
    input  logic           [APB_DATA_W-1:0] pwdata,
    input  logic           [           3:0] pstrb,
    output logic           [APB_DATA_W-1:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    output logic                            irq,
           oxl_cfg_if.regs                  regs
);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  localparam word_t ID_VALUE = 32'h4F58_4C31;

  // Register offsets
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_CTRL = 12'h004;
  localparam addr_t ADDR_STATUS = 12'h008;
  localparam addr_t ADDR_COMMIT = 12'h00C;
  localparam addr_t ADDR_INT_STATUS = 12'h010;
  localparam addr_t ADDR_INT_ENABLE = 12'h014;
  localparam addr_t ADDR_HOST_CFG = 12'h020;
  localparam addr_t ADDR_SCHED_WM = 12'h024;
  localparam addr_t ADDR_BLACKLIST = 12'h028;
  localparam addr_t ADDR_DRAIN_CFG = 12'h02C;
  localparam addr_t ADDR_REF_CFG = 12'h030;
  localparam addr_t ADDR_RAA_CFG = 12'h034;
  localparam addr_t ADDR_DRFM_CFG = 12'h038;
  localparam addr_t ADDR_SAMPLER_PROB = 12'h03C;
  localparam addr_t ADDR_SEED_A = 12'h040;
  localparam addr_t ADDR_SEED_B = 12'h044;
  localparam addr_t ADDR_READ_AGE = 12'h048;
  localparam addr_t ADDR_HIT_LIMIT = 12'h04C;
  localparam addr_t ADDR_PATROL_INTERVAL = 12'h050;
  localparam addr_t ADDR_BUCKET_CFG = 12'h054;
  localparam addr_t ADDR_BUCKET_LEAK = 12'h058;
  localparam addr_t ADDR_MARK = 12'h05C;
  localparam addr_t ADDR_REC_STATUS = 12'h060;
  localparam addr_t ADDR_REC_INFO = 12'h064;
  localparam addr_t ADDR_REC_ADDR_LO = 12'h068;
  localparam addr_t ADDR_REC_ADDR_HI = 12'h06C;
  localparam addr_t ADDR_REC_POP = 12'h070;
  localparam addr_t ADDR_CNT_CORRECTED = 12'h080;
  localparam addr_t ADDR_CNT_UNCORR = 12'h084;
  localparam addr_t ADDR_CNT_AXI_ERR = 12'h088;
  localparam addr_t ADDR_CNT_PHY_ERR = 12'h08C;
  localparam addr_t ADDR_CNT_DEMAND_DROP = 12'h090;
  localparam addr_t ADDR_CNT_SCRUB_WRITE = 12'h094;
  localparam addr_t ADDR_CNT_REFAB = 12'h098;
  localparam addr_t ADDR_CNT_REFSB = 12'h09C;
  localparam addr_t ADDR_CNT_RFM = 12'h0A0;
  localparam addr_t ADDR_CNT_DRFM = 12'h0A4;
  localparam addr_t ADDR_CNT_DRAIN = 12'h0A8;
  localparam addr_t ADDR_CNT_BLACKLIST = 12'h0AC;
  localparam addr_t ADDR_CNT_CLEAR = 12'h0B0;
  localparam addr_t ADDR_PATROL_LINE = 12'h0B4;
  localparam addr_t ADDR_CNT_EVENT_DROP = 12'h0B8;
  localparam addr_t ADDR_CNT_POST_RESET = 12'h0BC;
  localparam addr_t ADDR_CNT_FRT_SAT = 12'h0C0;
  localparam addr_t ADDR_CNT_DRFM_MERGE = 12'h0C4;
  localparam addr_t ADDR_POST_LEVEL = 12'h0C8;

  // Timing sets of twelve words, the active copy 0x40 above the shadow
  localparam int unsigned TIMING_WORDS = 12;
  localparam logic [5:0] TIMING_SHADOW_PAGE = 6'h04;
  localparam logic [5:0] TIMING_ACTIVE_PAGE = 6'h05;

  localparam logic [3:0] T_CAS = 4'd0;
  localparam logic [3:0] T_RCD_RP = 4'd1;
  localparam logic [3:0] T_RAS_RC = 4'd2;
  localparam logic [3:0] T_RRD = 4'd3;
  localparam logic [3:0] T_CCD = 4'd4;
  localparam logic [3:0] T_FAW = 4'd5;
  localparam logic [3:0] T_WTR = 4'd6;
  localparam logic [3:0] T_RTP_WR = 4'd7;
  localparam logic [3:0] T_TURN = 4'd8;
  localparam logic [3:0] T_RFC = 4'd9;
  localparam logic [3:0] T_RFM = 4'd10;
  localparam logic [3:0] T_REFI = 4'd11;

  // CTRL bits
  localparam int unsigned CTRL_REF_ENABLE = 0;
  localparam int unsigned CTRL_REF_SAME_BANK = 1;
  localparam int unsigned CTRL_RFM_ENABLE = 2;
  localparam int unsigned CTRL_DRFM_ENABLE = 3;
  localparam int unsigned CTRL_SAMPLER_ENABLE = 4;
  localparam int unsigned CTRL_BL_ENABLE = 5;
  localparam int unsigned CTRL_PATROL_ENABLE = 6;
  localparam int unsigned CTRL_DEMAND_ENABLE = 7;
  localparam int unsigned CTRL_AUTO_MARK_ENABLE = 8;
  localparam int unsigned CTRL_SCHED_ENABLE = 9;

  // MARK write bits
  localparam int unsigned MARK_SET = 0;
  localparam int unsigned MARK_CLEAR = 1;
  localparam int unsigned MARK_RANK = 4;
  localparam int unsigned MARK_DEVICE_LSB = 8;

  localparam cfg_t CFG_DEFAULT = '{
      req_id_lsb: 3'd0,
      rob_cap: 7'd16,
      rd_latency: 6'd16,
      wq_high: 6'd24,
      wq_low: 6'd8,
      wr_age_limit: 12'd512,
      bl_enable: 1'b1,
      bl_threshold: 8'd16,
      bl_interval: 16'd4096,
      sched_enable: 1'b0,
      drain_wr_max: 8'd32,
      drain_wr_min: 8'd8,
      drain_rd_min: 8'd8,
      rd_age_limit: 12'd256,
      row_hit_limit: 8'd16,
      maint_hit_limit: 8'd4,
      ref_enable: 1'b1,
      ref_same_bank: 1'b0,
      ref_postpone: 4'd4,
      rfm_enable: 1'b1,
      raaimt: 8'd64,
      raammt: 10'd192,
      drfm_enable: 1'b1,
      frt_window_log2: 4'd6,
      post_level: 20'd504,
      sampler_enable: 1'b1,
      sampler_prob: 16'd64,
      seed_a: 32'h6A09_E667,
      seed_b: 32'hBB67_AE85,
      patrol_enable: 1'b0,
      patrol_interval: 24'd4096,
      demand_enable: 1'b1,
      auto_mark_enable: 1'b1,
      bucket_threshold: 8'd16,
      bucket_leak: 24'd65536
  };

  localparam logic [IRQ_W-1:0] INT_ENABLE_DEFAULT = '1;

  cfg_t                   cfg_q;
  timing_t                shadow_q;
  timing_t                active_q;
  cfg_pulse_t             pulse_q;
  logic                   commit_req_q;
  logic       [IRQ_W-1:0] int_status_q;
  logic       [IRQ_W-1:0] int_enable_q;

  // Timing set word views
  function automatic word_t timing_word(input timing_t t, input logic [3:0] index);
    word_t word;
    word = '0;
    case (index)
      T_CAS:    word = {16'd0, t.cwl, t.cl};
      T_RCD_RP: word = {16'd0, t.rp, t.rcd};
      T_RAS_RC: word = {16'd0, t.rc, t.ras};
      T_RRD:    word = {16'd0, t.rrd_l, t.rrd_s};
      T_CCD:    word = {16'd0, t.ccd_l, t.ccd_s};
      T_FAW:    word = {24'd0, t.faw};
      T_WTR:    word = {16'd0, t.wtr_l, t.wtr_s};
      T_RTP_WR: word = {16'd0, t.wr, t.rtp};
      T_TURN:   word = {16'd0, t.rank_turn, t.rtw};
      T_RFC:    word = {4'd0, t.rfcsb, 4'd0, t.rfc};
      T_RFM:    word = {4'd0, t.drfm, 4'd0, t.rfm};
      T_REFI:   word = {16'd0, t.refi};
      default:  word = '0;
    endcase
    return word;
  endfunction

  function automatic timing_t timing_update(input timing_t t, input logic [3:0] index,
                                            input logic [27:0] word);
    timing_t next;
    next = t;
    case (index)
      T_CAS: begin
        next.cl  = word[7:0];
        next.cwl = word[15:8];
      end
      T_RCD_RP: begin
        next.rcd = word[7:0];
        next.rp  = word[15:8];
      end
      T_RAS_RC: begin
        next.ras = word[7:0];
        next.rc  = word[15:8];
      end
      T_RRD: begin
        next.rrd_s = word[7:0];
        next.rrd_l = word[15:8];
      end
      T_CCD: begin
        next.ccd_s = word[7:0];
        next.ccd_l = word[15:8];
      end
      T_FAW:   next.faw = word[7:0];
      T_WTR: begin
        next.wtr_s = word[7:0];
        next.wtr_l = word[15:8];
      end
      T_RTP_WR: begin
        next.rtp = word[7:0];
        next.wr  = word[15:8];
      end
      T_TURN: begin
        next.rtw       = word[7:0];
        next.rank_turn = word[15:8];
      end
      T_RFC: begin
        next.rfc   = word[11:0];
        next.rfcsb = word[27:16];
      end
      T_RFM: begin
        next.rfm  = word[11:0];
        next.drfm = word[27:16];
      end
      T_REFI:  next.refi = word[15:0];
      default: next = t;
    endcase
    return next;
  endfunction

  // Access decode
  logic  access;
  logic  aligned;
  addr_t reg_addr;
  logic  mapped;
  logic  write_en;
  word_t read_word;
  word_t strobe_mask;
  word_t merged_word;

  logic  timing_shadow_hit;
  logic  timing_active_hit;
  logic  timing_index_ok;

  assign access = psel && penable;
  assign aligned = (paddr[1:0] == 2'b00);
  assign reg_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign timing_index_ok = (32'(paddr[5:2]) < TIMING_WORDS);
  assign timing_shadow_hit = (paddr[11:6] == TIMING_SHADOW_PAGE) && timing_index_ok;
  assign timing_active_hit = (paddr[11:6] == TIMING_ACTIVE_PAGE) && timing_index_ok;

  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign merged_word = (read_word & ~strobe_mask) | (pwdata & strobe_mask);

  // Register read views
  word_t ctrl_word;
  word_t status_word;
  word_t mark_word;
  word_t rec_info_word;

  assign ctrl_word = {
    22'd0,
    cfg_q.sched_enable,
    cfg_q.auto_mark_enable,
    cfg_q.demand_enable,
    cfg_q.patrol_enable,
    cfg_q.bl_enable,
    cfg_q.sampler_enable,
    cfg_q.drfm_enable,
    cfg_q.rfm_enable,
    cfg_q.ref_same_bank,
    cfg_q.ref_enable
  };

  assign status_word = {
    6'd0,
    regs.refresh_st.frt_sat,
    regs.sched_st.recovery,
    regs.refresh_st.owed_r1,
    regs.refresh_st.owed_r0,
    regs.sched_st.blacklist,
    2'd0,
    regs.scrub_st.rec_overflow,
    regs.refresh_st.seed_b_zero,
    regs.refresh_st.seed_a_zero,
    commit_req_q,
    regs.sched_st.drain_mode,
    regs.host_st.idle
  };

  assign mark_word = {
    16'd0,
    regs.scrub_st.mark_dev_r1,
    3'd0,
    regs.scrub_st.mark_valid[1],
    regs.scrub_st.mark_dev_r0,
    3'd0,
    regs.scrub_st.mark_valid[0]
  };

  assign rec_info_word = {
    6'd0, regs.scrub_st.rec.dev_mask, 11'd0, regs.scrub_st.rec.rank, regs.scrub_st.rec.kind
  };

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    if (timing_shadow_hit) begin
      read_word = timing_word(shadow_q, paddr[5:2]);
    end else if (timing_active_hit) begin
      read_word = timing_word(active_q, paddr[5:2]);
    end else begin
      case (reg_addr)
        ADDR_ID: read_word = ID_VALUE;
        ADDR_CTRL: read_word = ctrl_word;
        ADDR_STATUS: read_word = status_word;
        ADDR_COMMIT: read_word = {31'd0, commit_req_q};
        ADDR_INT_STATUS: read_word = {{(APB_DATA_W - IRQ_W) {1'b0}}, int_status_q};
        ADDR_INT_ENABLE: read_word = {{(APB_DATA_W - IRQ_W) {1'b0}}, int_enable_q};
        ADDR_HOST_CFG:
        read_word = {10'd0, cfg_q.rd_latency, 1'b0, cfg_q.rob_cap, 5'd0, cfg_q.req_id_lsb};
        ADDR_SCHED_WM:
        read_word = {4'd0, cfg_q.wr_age_limit, 2'd0, cfg_q.wq_low, 2'd0, cfg_q.wq_high};
        ADDR_BLACKLIST: read_word = {cfg_q.bl_interval, 8'd0, cfg_q.bl_threshold};
        ADDR_DRAIN_CFG:
        read_word = {8'd0, cfg_q.drain_rd_min, cfg_q.drain_wr_min, cfg_q.drain_wr_max};
        ADDR_REF_CFG: read_word = {28'd0, cfg_q.ref_postpone};
        ADDR_RAA_CFG: read_word = {6'd0, cfg_q.raammt, 8'd0, cfg_q.raaimt};
        ADDR_DRFM_CFG: read_word = {28'd0, cfg_q.frt_window_log2};
        ADDR_SAMPLER_PROB: read_word = {16'd0, cfg_q.sampler_prob};
        ADDR_SEED_A: read_word = cfg_q.seed_a;
        ADDR_SEED_B: read_word = cfg_q.seed_b;
        ADDR_READ_AGE: read_word = {20'd0, cfg_q.rd_age_limit};
        ADDR_HIT_LIMIT: read_word = {16'd0, cfg_q.maint_hit_limit, cfg_q.row_hit_limit};
        ADDR_PATROL_INTERVAL: read_word = {8'd0, cfg_q.patrol_interval};
        ADDR_BUCKET_CFG: read_word = {24'd0, cfg_q.bucket_threshold};
        ADDR_BUCKET_LEAK: read_word = {8'd0, cfg_q.bucket_leak};
        ADDR_MARK: read_word = mark_word;
        ADDR_REC_STATUS:
        read_word = {
          regs.scrub_st.rec_drop_count, 14'd0, regs.scrub_st.rec_overflow, regs.scrub_st.rec_valid
        };
        ADDR_REC_INFO: read_word = rec_info_word;
        ADDR_REC_ADDR_LO: read_word = regs.scrub_st.rec.addr[31:0];
        ADDR_REC_ADDR_HI: read_word = {24'd0, regs.scrub_st.rec.addr[AXI_ADDR_W-1:32]};
        ADDR_REC_POP: read_word = '0;
        ADDR_CNT_CORRECTED: read_word = {16'd0, regs.scrub_st.corrected_count};
        ADDR_CNT_UNCORR: read_word = {16'd0, regs.scrub_st.uncorr_count};
        ADDR_CNT_AXI_ERR: read_word = {16'd0, regs.scrub_st.axi_err_count};
        ADDR_CNT_PHY_ERR: read_word = {16'd0, regs.scrub_st.phy_err_count};
        ADDR_CNT_DEMAND_DROP: read_word = {16'd0, regs.scrub_st.demand_drop_count};
        ADDR_CNT_SCRUB_WRITE: read_word = {16'd0, regs.scrub_st.scrub_write_count};
        ADDR_CNT_REFAB: read_word = {16'd0, regs.refresh_st.refab_count};
        ADDR_CNT_REFSB: read_word = {16'd0, regs.refresh_st.refsb_count};
        ADDR_CNT_RFM: read_word = {16'd0, regs.refresh_st.rfm_count};
        ADDR_CNT_DRFM: read_word = {16'd0, regs.refresh_st.drfm_count};
        ADDR_CNT_DRAIN: read_word = {16'd0, regs.sched_st.drain_count};
        ADDR_CNT_BLACKLIST: read_word = {16'd0, regs.sched_st.bl_count};
        ADDR_CNT_CLEAR: read_word = '0;
        ADDR_PATROL_LINE:
        read_word = {{(APB_DATA_W - LINE_ADDR_W) {1'b0}}, regs.scrub_st.patrol_line};
        ADDR_CNT_EVENT_DROP: read_word = {16'd0, regs.host_st.evq_drop_count};
        ADDR_CNT_POST_RESET: read_word = {16'd0, regs.host_st.post_reset_count};
        ADDR_CNT_FRT_SAT: read_word = {16'd0, regs.refresh_st.frt_sat_count};
        ADDR_CNT_DRFM_MERGE: read_word = {16'd0, regs.refresh_st.drfm_merge_count};
        ADDR_POST_LEVEL: read_word = {12'd0, cfg_q.post_level};
        default: begin
          read_word = '0;
          mapped    = 1'b0;
        end
      endcase
    end
  end

  // APB response
  assign pready   = access;
  assign pslverr  = access && !(aligned && mapped);
  assign prdata   = (access && !pwrite && aligned && mapped) ? read_word : '0;
  assign write_en = access && pwrite && aligned && mapped;

  // An RAAIMT of 0 would request an RFM in every cycle and a post level of 0 would post a DRFM
  // on every ACT, so such writes are dropped whole.
  logic raa_cfg_legal;
  logic post_level_legal;

  assign raa_cfg_legal = merged_word[7:0] != 8'd0;
  assign post_level_legal = merged_word[19:0] != 20'd0;

  // Configuration and shadow timing writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q    <= CFG_DEFAULT;
      shadow_q <= TIMING_DEFAULT;
    end else if (write_en) begin
      if (timing_shadow_hit) begin
        shadow_q <= timing_update(shadow_q, paddr[5:2], merged_word[27:0]);
      end
      case (reg_addr)
        ADDR_CTRL: begin
          cfg_q.ref_enable       <= merged_word[CTRL_REF_ENABLE];
          cfg_q.ref_same_bank    <= merged_word[CTRL_REF_SAME_BANK];
          cfg_q.rfm_enable       <= merged_word[CTRL_RFM_ENABLE];
          cfg_q.drfm_enable      <= merged_word[CTRL_DRFM_ENABLE];
          cfg_q.sampler_enable   <= merged_word[CTRL_SAMPLER_ENABLE];
          cfg_q.bl_enable        <= merged_word[CTRL_BL_ENABLE];
          cfg_q.patrol_enable    <= merged_word[CTRL_PATROL_ENABLE];
          cfg_q.demand_enable    <= merged_word[CTRL_DEMAND_ENABLE];
          cfg_q.auto_mark_enable <= merged_word[CTRL_AUTO_MARK_ENABLE];
          cfg_q.sched_enable     <= merged_word[CTRL_SCHED_ENABLE];
        end
        ADDR_HOST_CFG: begin
          cfg_q.req_id_lsb <= merged_word[2:0];
          cfg_q.rob_cap    <= merged_word[14:8];
          cfg_q.rd_latency <= merged_word[21:16];
        end
        ADDR_SCHED_WM: begin
          cfg_q.wq_high      <= merged_word[5:0];
          cfg_q.wq_low       <= merged_word[13:8];
          cfg_q.wr_age_limit <= merged_word[27:16];
        end
        ADDR_BLACKLIST: begin
          cfg_q.bl_threshold <= merged_word[7:0];
          cfg_q.bl_interval  <= merged_word[31:16];
        end
        ADDR_REF_CFG:         cfg_q.ref_postpone <= merged_word[3:0];
        ADDR_RAA_CFG: begin
          if (raa_cfg_legal) begin
            cfg_q.raaimt <= merged_word[7:0];
            cfg_q.raammt <= merged_word[25:16];
          end
        end
        ADDR_DRAIN_CFG: begin
          cfg_q.drain_wr_max <= merged_word[7:0];
          cfg_q.drain_wr_min <= merged_word[15:8];
          cfg_q.drain_rd_min <= merged_word[23:16];
        end
        ADDR_DRFM_CFG:        cfg_q.frt_window_log2 <= merged_word[3:0];
        ADDR_READ_AGE:        cfg_q.rd_age_limit <= merged_word[11:0];
        ADDR_HIT_LIMIT: begin
          cfg_q.row_hit_limit   <= merged_word[7:0];
          cfg_q.maint_hit_limit <= merged_word[15:8];
        end
        ADDR_POST_LEVEL: begin
          if (post_level_legal) cfg_q.post_level <= merged_word[19:0];
        end
        ADDR_SAMPLER_PROB:    cfg_q.sampler_prob <= merged_word[15:0];
        ADDR_SEED_A:          cfg_q.seed_a <= merged_word;
        ADDR_SEED_B:          cfg_q.seed_b <= merged_word;
        ADDR_PATROL_INTERVAL: cfg_q.patrol_interval <= merged_word[23:0];
        ADDR_BUCKET_CFG:      cfg_q.bucket_threshold <= merged_word[7:0];
        ADDR_BUCKET_LEAK:     cfg_q.bucket_leak <= merged_word[23:0];
        default:              ;
      endcase
    end
  end

  // Strobes to the units
  logic write_mark;

  assign write_mark = write_en && (reg_addr == ADDR_MARK) && pstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else begin
      pulse_q.seed_a_load <= write_en && (reg_addr == ADDR_SEED_A);
      pulse_q.seed_b_load <= write_en && (reg_addr == ADDR_SEED_B);
      pulse_q.mark_set    <= write_mark && pwdata[MARK_SET];
      pulse_q.mark_clear  <= write_mark && pwdata[MARK_CLEAR];
      pulse_q.mark_rank   <= pwdata[MARK_RANK+:RANK_W];
      pulse_q.mark_dev    <= pwdata[MARK_DEVICE_LSB+:DEV_W];
      pulse_q.rec_pop     <= write_en && (reg_addr == ADDR_REC_POP);
      pulse_q.cnt_clear   <= write_en && (reg_addr == ADDR_CNT_CLEAR);
    end
  end

  // Timing commit
  logic commit_write;
  logic commit_swap;

  assign commit_write = write_en && (reg_addr == ADDR_COMMIT) && pstrb[0] && pwdata[0];
  assign commit_swap  = commit_req_q && regs.quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_req_q <= 1'b0;
      active_q     <= TIMING_DEFAULT;
    end else if (commit_swap) begin
      commit_req_q <= 1'b0;
      active_q     <= shadow_q;
    end else if (commit_write) begin
      commit_req_q <= 1'b1;
    end
  end

  // Interrupts
  logic             seed_zero_write;
  logic [IRQ_W-1:0] int_set;
  logic [IRQ_W-1:0] int_clear;

  // Every zero seed raises the interrupt, even while the status bit is still set from an
  // earlier one, so it is taken from the write rather than from the status level.
  assign seed_zero_write = write_en && (reg_addr == ADDR_SEED_A || reg_addr == ADDR_SEED_B) &&
      (merged_word == '0);

  always_comb begin
    int_set = regs.scrub_st.irq_events;
    int_set[IRQ_SEED_ZERO] = regs.scrub_st.irq_events[IRQ_SEED_ZERO] || seed_zero_write;
    int_set[IRQ_FRT_SAT] = regs.scrub_st.irq_events[IRQ_FRT_SAT] || regs.refresh_st.frt_sat_event;
    int_set[IRQ_EVENT_DROP] = regs.scrub_st.irq_events[IRQ_EVENT_DROP] || regs.host_st.evq_drop;
  end

  assign int_clear = (write_en && (reg_addr == ADDR_INT_STATUS)) ?
      (pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= INT_ENABLE_DEFAULT;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (write_en && (reg_addr == ADDR_INT_ENABLE)) begin
        int_enable_q <= merged_word[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // Outputs to the units
  assign regs.cfg = cfg_q;
  assign regs.tim = active_q;
  assign regs.pulse = pulse_q;
  assign regs.commit_req = commit_req_q;
  assign regs.tim_swap = commit_swap;

  logic unused_host_st;
  assign unused_host_st = ^{regs.host_st.rob_used, regs.host_st.wq_used, regs.host_st.ar_used};

endmodule
