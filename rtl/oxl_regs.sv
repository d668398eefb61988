// APB register file
//
// An APB4 slave holds the static configuration, the shadow and active timing
// sets and the interrupt registers, and reads the units' status and counters.
// Writing COMMIT raises commit_req until the scheduler reports quiet, and the
// shadow set is copied to the active set in that cycle. Writes to CTRL, COMMIT,
// REF_CFG and HIT_LIMIT wait while oxl_regs_limit judges the programming limits,
// and a write that breaks one, or that a pending commit locks out, gets PSLVERR.
// The address is decoded in the setup phase into a one-hot select, so the access
// phase reads and writes from flops.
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
  localparam addr_t ADDR_RESERVED_0C4 = 12'h0C4;
  localparam addr_t ADDR_POST_LEVEL = 12'h0C8;
  localparam addr_t ADDR_BL_AGE = 12'h0CC;
  localparam addr_t ADDR_CNT_BUBBLE = 12'h0D0;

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
      fwd_wait: 8'd16,
      wq_high: 6'd24,
      wq_low: 6'd8,
      wr_age_limit: 12'd512,
      bl_enable: 1'b1,
      bl_threshold: 8'd16,
      bl_interval: 16'd4096,
      bl_age_limit: 12'd256,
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

  // Register index, one select bit each
  localparam int unsigned R_ID = 0;
  localparam int unsigned R_CTRL = 1;
  localparam int unsigned R_STATUS = 2;
  localparam int unsigned R_COMMIT = 3;
  localparam int unsigned R_INT_STATUS = 4;
  localparam int unsigned R_INT_ENABLE = 5;
  localparam int unsigned R_HOST_CFG = 6;
  localparam int unsigned R_SCHED_WM = 7;
  localparam int unsigned R_BLACKLIST = 8;
  localparam int unsigned R_DRAIN_CFG = 9;
  localparam int unsigned R_REF_CFG = 10;
  localparam int unsigned R_RAA_CFG = 11;
  localparam int unsigned R_DRFM_CFG = 12;
  localparam int unsigned R_SAMPLER_PROB = 13;
  localparam int unsigned R_SEED_A = 14;
  localparam int unsigned R_SEED_B = 15;
  localparam int unsigned R_READ_AGE = 16;
  localparam int unsigned R_HIT_LIMIT = 17;
  localparam int unsigned R_PATROL_INTERVAL = 18;
  localparam int unsigned R_BUCKET_CFG = 19;
  localparam int unsigned R_BUCKET_LEAK = 20;
  localparam int unsigned R_MARK = 21;
  localparam int unsigned R_REC_STATUS = 22;
  localparam int unsigned R_REC_INFO = 23;
  localparam int unsigned R_REC_ADDR_LO = 24;
  localparam int unsigned R_REC_ADDR_HI = 25;
  localparam int unsigned R_REC_POP = 26;
  localparam int unsigned R_CNT_CORRECTED = 27;
  localparam int unsigned R_CNT_UNCORR = 28;
  localparam int unsigned R_CNT_AXI_ERR = 29;
  localparam int unsigned R_CNT_PHY_ERR = 30;
  localparam int unsigned R_CNT_DEMAND_DROP = 31;
  localparam int unsigned R_CNT_SCRUB_WRITE = 32;
  localparam int unsigned R_CNT_REFAB = 33;
  localparam int unsigned R_CNT_REFSB = 34;
  localparam int unsigned R_CNT_RFM = 35;
  localparam int unsigned R_CNT_DRFM = 36;
  localparam int unsigned R_CNT_DRAIN = 37;
  localparam int unsigned R_CNT_BLACKLIST = 38;
  localparam int unsigned R_CNT_CLEAR = 39;
  localparam int unsigned R_PATROL_LINE = 40;
  localparam int unsigned R_CNT_EVENT_DROP = 41;
  localparam int unsigned R_CNT_POST_RESET = 42;
  localparam int unsigned R_CNT_FRT_SAT = 43;
  localparam int unsigned R_RESERVED_0C4 = 44;
  localparam int unsigned R_POST_LEVEL = 45;
  localparam int unsigned R_BL_AGE = 46;
  localparam int unsigned R_CNT_BUBBLE = 47;
  localparam int unsigned R_SHADOW = 48;
  localparam int unsigned R_ACTIVE = R_SHADOW + TIMING_WORDS;
  localparam int unsigned REG_COUNT = R_ACTIVE + TIMING_WORDS;

  function automatic addr_t reg_offset(input int unsigned index);
    addr_t offset;
    case (index)
      R_ID:              offset = ADDR_ID;
      R_CTRL:            offset = ADDR_CTRL;
      R_STATUS:          offset = ADDR_STATUS;
      R_COMMIT:          offset = ADDR_COMMIT;
      R_INT_STATUS:      offset = ADDR_INT_STATUS;
      R_INT_ENABLE:      offset = ADDR_INT_ENABLE;
      R_HOST_CFG:        offset = ADDR_HOST_CFG;
      R_SCHED_WM:        offset = ADDR_SCHED_WM;
      R_BLACKLIST:       offset = ADDR_BLACKLIST;
      R_DRAIN_CFG:       offset = ADDR_DRAIN_CFG;
      R_REF_CFG:         offset = ADDR_REF_CFG;
      R_RAA_CFG:         offset = ADDR_RAA_CFG;
      R_DRFM_CFG:        offset = ADDR_DRFM_CFG;
      R_SAMPLER_PROB:    offset = ADDR_SAMPLER_PROB;
      R_SEED_A:          offset = ADDR_SEED_A;
      R_SEED_B:          offset = ADDR_SEED_B;
      R_READ_AGE:        offset = ADDR_READ_AGE;
      R_HIT_LIMIT:       offset = ADDR_HIT_LIMIT;
      R_PATROL_INTERVAL: offset = ADDR_PATROL_INTERVAL;
      R_BUCKET_CFG:      offset = ADDR_BUCKET_CFG;
      R_BUCKET_LEAK:     offset = ADDR_BUCKET_LEAK;
      R_MARK:            offset = ADDR_MARK;
      R_REC_STATUS:      offset = ADDR_REC_STATUS;
      R_REC_INFO:        offset = ADDR_REC_INFO;
      R_REC_ADDR_LO:     offset = ADDR_REC_ADDR_LO;
      R_REC_ADDR_HI:     offset = ADDR_REC_ADDR_HI;
      R_REC_POP:         offset = ADDR_REC_POP;
      R_CNT_CORRECTED:   offset = ADDR_CNT_CORRECTED;
      R_CNT_UNCORR:      offset = ADDR_CNT_UNCORR;
      R_CNT_AXI_ERR:     offset = ADDR_CNT_AXI_ERR;
      R_CNT_PHY_ERR:     offset = ADDR_CNT_PHY_ERR;
      R_CNT_DEMAND_DROP: offset = ADDR_CNT_DEMAND_DROP;
      R_CNT_SCRUB_WRITE: offset = ADDR_CNT_SCRUB_WRITE;
      R_CNT_REFAB:       offset = ADDR_CNT_REFAB;
      R_CNT_REFSB:       offset = ADDR_CNT_REFSB;
      R_CNT_RFM:         offset = ADDR_CNT_RFM;
      R_CNT_DRFM:        offset = ADDR_CNT_DRFM;
      R_CNT_DRAIN:       offset = ADDR_CNT_DRAIN;
      R_CNT_BLACKLIST:   offset = ADDR_CNT_BLACKLIST;
      R_CNT_CLEAR:       offset = ADDR_CNT_CLEAR;
      R_PATROL_LINE:     offset = ADDR_PATROL_LINE;
      R_CNT_EVENT_DROP:  offset = ADDR_CNT_EVENT_DROP;
      R_CNT_POST_RESET:  offset = ADDR_CNT_POST_RESET;
      R_CNT_FRT_SAT:     offset = ADDR_CNT_FRT_SAT;
      R_RESERVED_0C4:    offset = ADDR_RESERVED_0C4;
      R_POST_LEVEL:      offset = ADDR_POST_LEVEL;
      R_BL_AGE:          offset = ADDR_BL_AGE;
      R_CNT_BUBBLE:      offset = ADDR_CNT_BUBBLE;
      default: begin
        if (index < R_ACTIVE) begin
          offset = {TIMING_SHADOW_PAGE, 4'(index - R_SHADOW), 2'b00};
        end else begin
          offset = {TIMING_ACTIVE_PAGE, 4'(index - R_ACTIVE), 2'b00};
        end
      end
    endcase
    return offset;
  endfunction

  // Setup phase decode
  //
  // The address is decoded while PENABLE is low and the select is taken from a
  // flop in the access phase, so the read mux and the write enables never wait
  // on paddr. The select is cleared in every other cycle.
  logic [REG_COUNT-1:0] select_d;
  logic [REG_COUNT-1:0] select_q;
  logic                 error_q;
  logic                 setup;
  logic                 access;
  logic                 access_end;
  logic                 slow_d;
  logic                 slow_q;
  logic                 limit_done;
  logic                 limit_pass;

  assign setup      = psel && !penable;
  assign access     = psel && penable;
  assign access_end = access && (!slow_q || limit_done);

  always_comb begin
    select_d = '0;
    if (setup && paddr[1:0] == 2'b00) begin
      for (int unsigned i = 0; i < REG_COUNT; i++) begin
        select_d[i] = (paddr[APB_ADDR_W-1:2] == reg_offset(i)[APB_ADDR_W-1:2]);
      end
    end
  end

  // The select is held through the wait states of a checked write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q <= '0;
      error_q  <= 1'b0;
      slow_q   <= 1'b0;
    end else if (!(access && !access_end)) begin
      select_q <= select_d;
      error_q  <= setup && (select_d == '0);
      slow_q   <= slow_d;
    end
  end

  // Writes refused while COMMIT reads 1
  //
  // The shadow set, REF_CFG, HIT_LIMIT and a change of the three refresh bits
  // of CTRL are decoded in the setup phase from the held pwdata and pstrb.
  // COMMIT is watched in every access cycle, so a write whose access phase
  // ends in the swap cycle is still refused.
  logic locked_d;
  logic locked_q;
  logic commit_seen_q;
  logic commit_bit_d;
  logic commit_bit_q;
  logic ctrl_change;
  logic lock_refused;
  logic limit_refused;
  logic refused;

  assign ctrl_change = pstrb[0] &&
      (pwdata[CTRL_REF_ENABLE] != cfg_q.ref_enable ||
       pwdata[CTRL_REF_SAME_BANK] != cfg_q.ref_same_bank ||
       pwdata[CTRL_RFM_ENABLE] != cfg_q.rfm_enable);

  assign locked_d = pwrite && (select_d[R_REF_CFG] || select_d[R_HIT_LIMIT] ||
      (|select_d[R_SHADOW+:TIMING_WORDS]) || (select_d[R_CTRL] && ctrl_change));

  assign slow_d = pwrite && (select_d[R_CTRL] || select_d[R_COMMIT] || select_d[R_REF_CFG] ||
      select_d[R_HIT_LIMIT]);

  assign commit_bit_d = pstrb[0] && pwdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q      <= 1'b0;
      commit_bit_q  <= 1'b0;
      commit_seen_q <= 1'b0;
    end else if (setup) begin
      locked_q      <= locked_d;
      commit_bit_q  <= commit_bit_d;
      commit_seen_q <= 1'b0;
    end else if (access) begin
      commit_seen_q <= commit_seen_q || commit_req_q;
    end
  end

  // A COMMIT write that finds COMMIT at 1 has no effect and is not judged
  assign lock_refused = locked_q && (commit_req_q || commit_seen_q);
  assign limit_refused = slow_q && !limit_pass &&
      !(select_q[R_COMMIT] && (!commit_bit_q || commit_req_q));
  assign refused = access_end && (lock_refused || limit_refused);

  // Register read views
  word_t ctrl_word;
  word_t status_word;
  word_t mark_word;
  word_t rec_info_word;
  word_t view [REG_COUNT];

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
    4'd0,
    regs.refresh_st.guard[RANKS-1],
    regs.refresh_st.guard[0],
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
    view[R_ID] = ID_VALUE;
    view[R_CTRL] = ctrl_word;
    view[R_STATUS] = status_word;
    view[R_COMMIT] = {31'd0, commit_req_q};
    view[R_INT_STATUS] = {{(APB_DATA_W - IRQ_W) {1'b0}}, int_status_q};
    view[R_INT_ENABLE] = {{(APB_DATA_W - IRQ_W) {1'b0}}, int_enable_q};
    view[R_HOST_CFG] = {
      cfg_q.fwd_wait, 2'd0, cfg_q.rd_latency, 1'b0, cfg_q.rob_cap, 5'd0, cfg_q.req_id_lsb
    };
    view[R_SCHED_WM] = {4'd0, cfg_q.wr_age_limit, 2'd0, cfg_q.wq_low, 2'd0, cfg_q.wq_high};
    view[R_BLACKLIST] = {cfg_q.bl_interval, 8'd0, cfg_q.bl_threshold};
    view[R_DRAIN_CFG] = {8'd0, cfg_q.drain_rd_min, cfg_q.drain_wr_min, cfg_q.drain_wr_max};
    view[R_REF_CFG] = {28'd0, cfg_q.ref_postpone};
    view[R_RAA_CFG] = {6'd0, cfg_q.raammt, 8'd0, cfg_q.raaimt};
    view[R_DRFM_CFG] = {28'd0, cfg_q.frt_window_log2};
    view[R_SAMPLER_PROB] = {16'd0, cfg_q.sampler_prob};
    view[R_SEED_A] = cfg_q.seed_a;
    view[R_SEED_B] = cfg_q.seed_b;
    view[R_READ_AGE] = {20'd0, cfg_q.rd_age_limit};
    view[R_HIT_LIMIT] = {16'd0, cfg_q.maint_hit_limit, cfg_q.row_hit_limit};
    view[R_PATROL_INTERVAL] = {8'd0, cfg_q.patrol_interval};
    view[R_BUCKET_CFG] = {24'd0, cfg_q.bucket_threshold};
    view[R_BUCKET_LEAK] = {8'd0, cfg_q.bucket_leak};
    view[R_MARK] = mark_word;
    view[R_REC_STATUS] = {
      regs.scrub_st.rec_drop_count, 14'd0, regs.scrub_st.rec_overflow, regs.scrub_st.rec_valid
    };
    view[R_REC_INFO] = rec_info_word;
    view[R_REC_ADDR_LO] = regs.scrub_st.rec.addr[31:0];
    view[R_REC_ADDR_HI] = {24'd0, regs.scrub_st.rec.addr[AXI_ADDR_W-1:32]};
    view[R_REC_POP] = '0;
    view[R_CNT_CORRECTED] = {16'd0, regs.scrub_st.corrected_count};
    view[R_CNT_UNCORR] = {16'd0, regs.scrub_st.uncorr_count};
    view[R_CNT_AXI_ERR] = {16'd0, regs.scrub_st.axi_err_count};
    view[R_CNT_PHY_ERR] = {16'd0, regs.scrub_st.phy_err_count};
    view[R_CNT_DEMAND_DROP] = {16'd0, regs.scrub_st.demand_drop_count};
    view[R_CNT_SCRUB_WRITE] = {16'd0, regs.scrub_st.scrub_write_count};
    view[R_CNT_REFAB] = {16'd0, regs.refresh_st.refab_count};
    view[R_CNT_REFSB] = {16'd0, regs.refresh_st.refsb_count};
    view[R_CNT_RFM] = {16'd0, regs.refresh_st.rfm_count};
    view[R_CNT_DRFM] = {16'd0, regs.refresh_st.drfm_count};
    view[R_CNT_DRAIN] = {16'd0, regs.sched_st.drain_count};
    view[R_CNT_BLACKLIST] = {16'd0, regs.sched_st.bl_count};
    view[R_CNT_CLEAR] = '0;
    view[R_PATROL_LINE] = {{(APB_DATA_W - LINE_ADDR_W) {1'b0}}, regs.scrub_st.patrol_line};
    view[R_CNT_EVENT_DROP] = {16'd0, regs.host_st.evq_drop_count};
    view[R_CNT_POST_RESET] = {16'd0, regs.host_st.post_reset_count};
    view[R_CNT_FRT_SAT] = {16'd0, regs.refresh_st.frt_sat_count};
    view[R_RESERVED_0C4] = '0;
    view[R_POST_LEVEL] = {12'd0, cfg_q.post_level};
    view[R_BL_AGE] = {20'd0, cfg_q.bl_age_limit};
    view[R_CNT_BUBBLE] = {16'd0, regs.host_st.bubble_count};
    for (int unsigned k = 0; k < TIMING_WORDS; k++) begin
      view[R_SHADOW+k] = timing_word(shadow_q, 4'(k));
      view[R_ACTIVE+k] = timing_word(active_q, 4'(k));
    end
  end

  // Read mux, an AND-OR over the one-hot select
  word_t read_word;

  always_comb begin
    read_word = '0;
    for (int unsigned i = 0; i < REG_COUNT; i++) begin
      read_word = read_word | (view[i] & {APB_DATA_W{select_q[i]}});
    end
  end

  // APB response
  assign pready  = access_end;
  assign pslverr = access_end && (error_q || refused);
  assign prdata  = (access && !pwrite) ? read_word : '0;

  // Write enables and byte merge
  //
  // Every register merges pwdata into its own view, so a write needs no read
  // mux. Only the selected word is used.
  logic  [REG_COUNT-1:0] write_sel;
  word_t                 strobe_mask;
  word_t                 merged      [REG_COUNT];

  assign write_sel   = (access_end && pwrite && !refused) ? select_q : '0;
  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always_comb begin
    for (int unsigned i = 0; i < REG_COUNT; i++) begin
      merged[i] = (view[i] & ~strobe_mask) | (pwdata & strobe_mask);
    end
  end

  // An RAAIMT of 0 would request an RFM in every cycle and a post level of 0 would post a DRFM
  // on every ACT, so such writes are dropped whole.
  logic raa_cfg_legal;
  logic post_level_legal;

  assign raa_cfg_legal = merged[R_RAA_CFG][7:0] != 8'd0;
  assign post_level_legal = merged[R_POST_LEVEL][19:0] != 20'd0;

  // Configuration and shadow timing writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q    <= CFG_DEFAULT;
      shadow_q <= TIMING_DEFAULT;
    end else begin
      for (int unsigned k = 0; k < TIMING_WORDS; k++) begin
        if (write_sel[R_SHADOW+k]) begin
          shadow_q <= timing_update(shadow_q, 4'(k), merged[R_SHADOW+k][27:0]);
        end
      end

      if (write_sel[R_CTRL]) begin
        cfg_q.ref_enable       <= merged[R_CTRL][CTRL_REF_ENABLE];
        cfg_q.ref_same_bank    <= merged[R_CTRL][CTRL_REF_SAME_BANK];
        cfg_q.rfm_enable       <= merged[R_CTRL][CTRL_RFM_ENABLE];
        cfg_q.drfm_enable      <= merged[R_CTRL][CTRL_DRFM_ENABLE];
        cfg_q.sampler_enable   <= merged[R_CTRL][CTRL_SAMPLER_ENABLE];
        cfg_q.bl_enable        <= merged[R_CTRL][CTRL_BL_ENABLE];
        cfg_q.patrol_enable    <= merged[R_CTRL][CTRL_PATROL_ENABLE];
        cfg_q.demand_enable    <= merged[R_CTRL][CTRL_DEMAND_ENABLE];
        cfg_q.auto_mark_enable <= merged[R_CTRL][CTRL_AUTO_MARK_ENABLE];
        cfg_q.sched_enable     <= merged[R_CTRL][CTRL_SCHED_ENABLE];
      end

      if (write_sel[R_HOST_CFG]) begin
        cfg_q.req_id_lsb <= merged[R_HOST_CFG][2:0];
        cfg_q.rob_cap    <= merged[R_HOST_CFG][14:8];
        cfg_q.rd_latency <= merged[R_HOST_CFG][21:16];
        cfg_q.fwd_wait   <= merged[R_HOST_CFG][31:24];
      end

      if (write_sel[R_SCHED_WM]) begin
        cfg_q.wq_high      <= merged[R_SCHED_WM][5:0];
        cfg_q.wq_low       <= merged[R_SCHED_WM][13:8];
        cfg_q.wr_age_limit <= merged[R_SCHED_WM][27:16];
      end

      if (write_sel[R_BLACKLIST]) begin
        cfg_q.bl_threshold <= merged[R_BLACKLIST][7:0];
        cfg_q.bl_interval  <= merged[R_BLACKLIST][31:16];
      end

      if (write_sel[R_REF_CFG]) cfg_q.ref_postpone <= merged[R_REF_CFG][3:0];

      if (write_sel[R_RAA_CFG] && raa_cfg_legal) begin
        cfg_q.raaimt <= merged[R_RAA_CFG][7:0];
        cfg_q.raammt <= merged[R_RAA_CFG][25:16];
      end

      if (write_sel[R_DRAIN_CFG]) begin
        cfg_q.drain_wr_max <= merged[R_DRAIN_CFG][7:0];
        cfg_q.drain_wr_min <= merged[R_DRAIN_CFG][15:8];
        cfg_q.drain_rd_min <= merged[R_DRAIN_CFG][23:16];
      end

      if (write_sel[R_BL_AGE]) cfg_q.bl_age_limit <= merged[R_BL_AGE][11:0];
      if (write_sel[R_DRFM_CFG]) cfg_q.frt_window_log2 <= merged[R_DRFM_CFG][3:0];
      if (write_sel[R_READ_AGE]) cfg_q.rd_age_limit <= merged[R_READ_AGE][11:0];

      if (write_sel[R_HIT_LIMIT]) begin
        cfg_q.row_hit_limit   <= merged[R_HIT_LIMIT][7:0];
        cfg_q.maint_hit_limit <= merged[R_HIT_LIMIT][15:8];
      end

      if (write_sel[R_POST_LEVEL] && post_level_legal) begin
        cfg_q.post_level <= merged[R_POST_LEVEL][19:0];
      end

      if (write_sel[R_SAMPLER_PROB]) cfg_q.sampler_prob <= merged[R_SAMPLER_PROB][15:0];
      if (write_sel[R_SEED_A]) cfg_q.seed_a <= merged[R_SEED_A];
      if (write_sel[R_SEED_B]) cfg_q.seed_b <= merged[R_SEED_B];
      if (write_sel[R_PATROL_INTERVAL]) cfg_q.patrol_interval <= merged[R_PATROL_INTERVAL][23:0];
      if (write_sel[R_BUCKET_CFG]) cfg_q.bucket_threshold <= merged[R_BUCKET_CFG][7:0];
      if (write_sel[R_BUCKET_LEAK]) cfg_q.bucket_leak <= merged[R_BUCKET_LEAK][23:0];
    end
  end

  // Programming limits
  //
  // The values that the write would put in force are taken in its setup
  // phase, and the set is chosen from the registered select, so paddr does
  // not reach the check.
  logic    limit_start;
  logic    limit_shadow_q;
  logic    limit_same_bank;
  timing_t limit_set;

  // A rank takes a new REF_SAME_BANK at its own time, so both modes count until every rank has
  assign limit_same_bank = select_d[R_CTRL] ? merged[R_CTRL][CTRL_REF_SAME_BANK] :
      cfg_q.ref_same_bank;

  assign limit_start = setup && slow_d;

  always_ff @(posedge clk) begin
    if (!rst_n) limit_shadow_q <= 1'b0;
    else if (limit_start) limit_shadow_q <= select_d[R_COMMIT];
  end

  assign limit_set = limit_shadow_q ? shadow_q : active_q;

  oxl_regs_limit u_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (limit_start),
      .tim       (limit_set),
      .postpone  (select_d[R_REF_CFG] ? merged[R_REF_CFG][3:0] : cfg_q.ref_postpone),
      .maint_hit (select_d[R_HIT_LIMIT] ? merged[R_HIT_LIMIT][15:8] : cfg_q.maint_hit_limit),
      .same_bank (limit_same_bank || (|regs.ref_mode)),
      .all_bank  (!limit_same_bank || !(&regs.ref_mode)),
      .ref_enable(select_d[R_CTRL] ? merged[R_CTRL][CTRL_REF_ENABLE] : cfg_q.ref_enable),
      .done      (limit_done),
      .pass      (limit_pass)
  );

  // Strobes to the units
  logic write_mark;

  assign write_mark = write_sel[R_MARK] && pstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else begin
      pulse_q.seed_a_load <= write_sel[R_SEED_A];
      pulse_q.seed_b_load <= write_sel[R_SEED_B];
      pulse_q.mark_set    <= write_mark && pwdata[MARK_SET];
      pulse_q.mark_clear  <= write_mark && pwdata[MARK_CLEAR];
      pulse_q.mark_rank   <= pwdata[MARK_RANK+:RANK_W];
      pulse_q.mark_dev    <= pwdata[MARK_DEVICE_LSB+:DEV_W];
      pulse_q.rec_pop     <= write_sel[R_REC_POP];
      pulse_q.cnt_clear   <= write_sel[R_CNT_CLEAR];
    end
  end

  // Timing commit
  logic commit_write;
  logic commit_swap;

  assign commit_write = write_sel[R_COMMIT] && pstrb[0] && pwdata[0];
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
  assign seed_zero_write = (write_sel[R_SEED_A] && merged[R_SEED_A] == '0) ||
      (write_sel[R_SEED_B] && merged[R_SEED_B] == '0);

  always_comb begin
    int_set = regs.scrub_st.irq_events;
    int_set[IRQ_SEED_ZERO] = regs.scrub_st.irq_events[IRQ_SEED_ZERO] || seed_zero_write;
    int_set[IRQ_FRT_SAT] = regs.scrub_st.irq_events[IRQ_FRT_SAT] || regs.refresh_st.frt_sat_event;
    int_set[IRQ_EVENT_DROP] = regs.scrub_st.irq_events[IRQ_EVENT_DROP] || regs.host_st.evq_drop;
  end

  assign int_clear = write_sel[R_INT_STATUS] ? (pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= INT_ENABLE_DEFAULT;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (write_sel[R_INT_ENABLE]) begin
        int_enable_q <= merged[R_INT_ENABLE][IRQ_W-1:0];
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
