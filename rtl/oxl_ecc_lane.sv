// One codeword lane of the RS(20,16) correction pipeline.
// Without an erasure it finds up to two errors from the Newton identities,
// and with a marked device it removes the two erasures from the syndromes and
// finds at most one further error. Roots come from a Chien search unrolled over
// the 20 positions, values from closed forms, so no stage holds more than two
// multiplies and one inversion lookup. The error vector leaves after five stages.
module oxl_ecc_lane
  import oxl_pkg::*;
  import oxl_gf_pkg::*;
  import oxl_ecc_pkg::*;
(
    input  logic                                clk,
    // stage load enables, bit 0 takes the syndromes
    input  logic [  LANE_STAGES-1:0]            load,
    input  sym_t [CHECK_SYMBOLS-1:0]            syndrome,
    input  logic                                erase,
    input  logic [        DEV_W-1:0]            erase_dev,
    output logic [   CW_SYMBOLS-1:0][SYM_W-1:0] error,
    output logic                                fail
);

  typedef enum logic [2:0] {
    MODE_CLEAN,
    MODE_SINGLE,
    MODE_DOUBLE,
    MODE_ERASE,
    MODE_ERASE_EXTRA
  } mode_e;

  localparam dev_table_t ERASE_SUM = erase_sum_table();
  localparam dev_table_t ERASE_PRODUCT = erase_product_table();
  localparam dev_table_t ERASE_INV_SUM = erase_inv_sum_table();
  localparam dev_table_t ERASE_Y2_RATIO = erase_y2_ratio_table();
  localparam dev_pos_table_t ERASE_INV_GAMMA = erase_inv_gamma_table();
  localparam dev_pos_table_t ERASE_SLOPE = erase_slope_table();
  localparam dev_mask_table_t ERASE_POS_FIRST = erase_position_table(0);
  localparam dev_mask_table_t ERASE_POS_SECOND = erase_position_table(1);

  // Stage 1: locator coefficients
  sym_t [CHECK_SYMBOLS-1:0] s1_syn;
  logic                     s1_erase;
  logic [        DEV_W-1:0] s1_dev;

  always_ff @(posedge clk) begin
    if (load[0]) begin
      s1_syn   <= syndrome;
      s1_erase <= erase;
      s1_dev   <= erase_dev;
    end
  end

  sym_t  det;
  sym_t  lambda1;
  sym_t  lambda2;
  sym_t  u0;
  sym_t  u1;
  sym_t  base;
  sym_t  coef0;
  sym_t  coef1;
  sym_t  coef2;
  mode_e mode1;
  logic  bad1;

  always_comb begin
    det = gf_sq(s1_syn[1]) ^ gf_mul(s1_syn[0], s1_syn[2]);
    lambda1 = gf_mul(s1_syn[1], s1_syn[2]) ^ gf_mul(s1_syn[0], s1_syn[3]);
    lambda2 = gf_sq(s1_syn[2]) ^ gf_mul(s1_syn[1], s1_syn[3]);

    // syndromes with both erasures removed
    u0 = s1_syn[2] ^ gf_mul(ERASE_SUM[s1_dev], s1_syn[1]) ^
        gf_mul(ERASE_PRODUCT[s1_dev], s1_syn[0]);
    u1 = s1_syn[3] ^ gf_mul(ERASE_SUM[s1_dev], s1_syn[2]) ^
        gf_mul(ERASE_PRODUCT[s1_dev], s1_syn[1]);
    base = gf_mul(s1_syn[1], ERASE_INV_SUM[s1_dev]) ^ gf_mul(s1_syn[0], ERASE_Y2_RATIO[s1_dev]);

    bad1 = 1'b0;
    if (s1_erase) begin
      mode1 = (u0 != '0 || u1 != '0) ? MODE_ERASE_EXTRA : MODE_ERASE;
      coef0 = u0;
      coef1 = u1;
      coef2 = '0;
    end else if (det != '0) begin
      mode1 = MODE_DOUBLE;
      coef0 = det;
      coef1 = lambda1;
      coef2 = lambda2;
    end else if (s1_syn == '0) begin
      // a clean codeword in a line that needs correction elsewhere
      mode1 = MODE_CLEAN;
      coef0 = '0;
      coef1 = '0;
      coef2 = '0;
    end else begin
      // one error at S1 / S0 only if the higher syndromes follow it
      mode1 = MODE_SINGLE;
      coef0 = s1_syn[0];
      coef1 = s1_syn[1];
      coef2 = '0;
      bad1  = (lambda1 != '0) || (lambda2 != '0);
    end
  end

  // Stage 2: Chien search
  sym_t s2_coef0;
  sym_t s2_coef1;
  sym_t s2_coef2;
  mode_e s2_mode;
  logic s2_bad;
  sym_t s2_u0;
  sym_t s2_base;
  sym_t s2_s0;
  sym_t s2_s1;
  logic [DEV_W-1:0] s2_dev;

  always_ff @(posedge clk) begin
    if (load[1]) begin
      s2_coef0 <= coef0;
      s2_coef1 <= coef1;
      s2_coef2 <= coef2;
      s2_mode  <= mode1;
      s2_bad   <= bad1;
      s2_u0    <= u0;
      s2_base  <= base;
      s2_s0    <= s1_syn[0];
      s2_s1    <= s1_syn[1];
      s2_dev   <= s1_dev;
    end
  end

  logic [CW_SYMBOLS-1:0] roots;

  always_comb begin
    for (int unsigned i = 0; i < CW_SYMBOLS; i++) begin
      sym_t value;
      for (int unsigned k = 0; k < SYM_W; k++) begin
        value[k] = ^({s2_coef2, s2_coef1, s2_coef0} & RS_CHIEN_MASK[i][k]);
      end
      roots[i] = (value == '0);
    end

    // an extra error never sits on an erased position
    if (s2_mode == MODE_ERASE || s2_mode == MODE_CLEAN) begin
      roots = '0;
    end else if (s2_mode == MODE_ERASE_EXTRA) begin
      roots &= ~(ERASE_POS_FIRST[s2_dev] | ERASE_POS_SECOND[s2_dev]);
    end
  end

  // Stage 3: root count and locators
  logic  [CW_SYMBOLS-1:0] s3_roots;
  mode_e                  s3_mode;
  logic                   s3_bad;
  sym_t                   s3_u0;
  sym_t                   s3_base;
  sym_t                   s3_s0;
  sym_t                   s3_s1;
  logic  [     DEV_W-1:0] s3_dev;

  always_ff @(posedge clk) begin
    if (load[2]) begin
      s3_roots <= roots;
      s3_mode  <= s2_mode;
      s3_bad   <= s2_bad;
      s3_u0    <= s2_u0;
      s3_base  <= s2_base;
      s3_s0    <= s2_s0;
      s3_s1    <= s2_s1;
      s3_dev   <= s2_dev;
    end
  end

  logic [CW_SYMBOLS-1:0] first;
  logic [CW_SYMBOLS-1:0] last;
  logic                  one_root;
  logic                  two_roots;
  logic                  fail3;
  sym_t                  x_first;
  sym_t                  x_last;
  sym_t                  locator_sum;
  sym_t                  numerator;
  sym_t                  inv_gamma;
  sym_t                  slope;

  always_comb begin
    logic below;
    logic above;

    // lowest and highest root as one-hot vectors
    below = 1'b0;
    for (int unsigned i = 0; i < CW_SYMBOLS; i++) begin
      first[i] = s3_roots[i] && !below;
      below |= s3_roots[i];
    end
    above = 1'b0;
    for (int i = CW_SYMBOLS - 1; i >= 0; i--) begin
      last[i] = s3_roots[i] && !above;
      above |= s3_roots[i];
    end

    one_root  = (s3_roots != '0) && ((s3_roots & ~first) == '0);
    two_roots = (first != last) && ((s3_roots & ~first & ~last) == '0);

    unique case (s3_mode)
      MODE_SINGLE:      fail3 = s3_bad || !one_root;
      MODE_DOUBLE:      fail3 = !two_roots;
      MODE_ERASE_EXTRA: fail3 = !one_root;
      default:          fail3 = 1'b0;
    endcase

    x_first   = '0;
    x_last    = '0;
    inv_gamma = '0;
    slope     = '0;
    for (int unsigned i = 0; i < CW_SYMBOLS; i++) begin
      x_first |= first[i] ? gf_alpha(int'(i)) : '0;
      x_last |= last[i] ? gf_alpha(int'(i)) : '0;
      inv_gamma |= first[i] ? ERASE_INV_GAMMA[s3_dev][i] : '0;
      slope |= first[i] ? ERASE_SLOPE[s3_dev][i] : '0;
    end

    // two errors: e_first = (S1 + S0 X_last) / (X_first + X_last), split over
    // two stages because the inversion and a multiply fill one stage
    locator_sum = x_first ^ x_last;
    numerator   = s3_s1 ^ gf_mul(s3_s0, x_last);
  end

  // Stage 4: error values
  logic  [CW_SYMBOLS-1:0] s4_first;
  logic  [CW_SYMBOLS-1:0] s4_last;
  mode_e                  s4_mode;
  logic                   s4_fail;
  sym_t                   s4_locator_sum;
  sym_t                   s4_numerator;
  sym_t                   s4_inv_gamma;
  sym_t                   s4_slope;
  sym_t                   s4_u0;
  sym_t                   s4_base;
  sym_t                   s4_s0;
  logic  [     DEV_W-1:0] s4_dev;

  always_ff @(posedge clk) begin
    if (load[3]) begin
      s4_first       <= first;
      s4_last        <= last;
      s4_mode        <= s3_mode;
      s4_fail        <= fail3;
      s4_locator_sum <= locator_sum;
      s4_numerator   <= numerator;
      s4_inv_gamma   <= inv_gamma;
      s4_slope       <= slope;
      s4_u0          <= s3_u0;
      s4_base        <= s3_base;
      s4_s0          <= s3_s0;
      s4_dev         <= s3_dev;
    end
  end

  sym_t value_first;
  sym_t value_last;
  sym_t value_erase1;
  sym_t value_erase2;
  sym_t extra;

  always_comb begin
    extra        = gf_mul(s4_u0, s4_inv_gamma);
    value_erase1 = s4_base ^ gf_mul(extra, s4_slope);
    value_erase2 = s4_s0 ^ extra ^ value_erase1;
    value_first  = '0;
    value_last   = '0;
    unique case (s4_mode)
      MODE_DOUBLE: begin
        value_first = gf_mul(s4_numerator, gf_inv(s4_locator_sum));
        value_last  = s4_s0 ^ value_first;
      end
      MODE_SINGLE: value_first = s4_s0;
      default:     value_first = extra;
    endcase
  end

  // Stage 5: error vector
  logic [CW_SYMBOLS-1:0] s5_first;
  logic [CW_SYMBOLS-1:0] s5_last;
  logic                  s5_erase;
  logic                  s5_fail;
  sym_t                  s5_value_first;
  sym_t                  s5_value_last;
  sym_t                  s5_value_erase1;
  sym_t                  s5_value_erase2;
  logic [     DEV_W-1:0] s5_dev;

  always_ff @(posedge clk) begin
    if (load[4]) begin
      s5_first        <= s4_first;
      s5_last         <= s4_last & ~s4_first;
      s5_erase        <= (s4_mode == MODE_ERASE) || (s4_mode == MODE_ERASE_EXTRA);
      s5_fail         <= s4_fail;
      s5_value_first  <= value_first;
      s5_value_last   <= value_last;
      s5_value_erase1 <= value_erase1;
      s5_value_erase2 <= value_erase2;
      s5_dev          <= s4_dev;
    end
  end

  always_comb begin
    logic [CW_SYMBOLS-1:0] at_erase1;
    logic [CW_SYMBOLS-1:0] at_erase2;
    at_erase1 = s5_erase ? ERASE_POS_FIRST[s5_dev] : '0;
    at_erase2 = s5_erase ? ERASE_POS_SECOND[s5_dev] : '0;
    for (int unsigned i = 0; i < CW_SYMBOLS; i++) begin
      error[i] = (s5_first[i] ? s5_value_first : '0)
               | (s5_last[i] ? s5_value_last : '0)
               | (at_erase1[i] ? s5_value_erase1 : '0)
               | (at_erase2[i] ? s5_value_erase2 : '0);
      error[i] = s5_fail ? '0 : error[i];
    end
  end

  assign fail = s5_fail;

endmodule
