// GF(2^8) arithmetic and RS(20,16) symbol placement
package oxl_ecc_pkg;
  import oxl_pkg::*;
  import oxl_gf_pkg::*;

  typedef logic [SYM_W-1:0] sym_t;

  localparam int unsigned CHECK_SYMBOLS = CW_SYMBOLS - CW_DATA_SYMBOLS;
  localparam int unsigned FIELD_ORDER = 255;
  localparam int unsigned DEV_CODES = 16;

  // Correction pipeline: lane stages, then the line check
  localparam int unsigned LANE_STAGES = 5;
  localparam int unsigned SLOW_STAGES = LANE_STAGES + 1;

  // One AND plane and one balanced XOR tree per product bit
  function automatic sym_t gf_mul(input sym_t a, input sym_t b);
    logic [SYM_W*SYM_W-1:0] plane;
    sym_t product;
    for (int i = 0; i < SYM_W; i++) plane[SYM_W*i+:SYM_W] = {SYM_W{a[i]}} & b;
    for (int k = 0; k < SYM_W; k++) product[k] = ^(plane & GF_MUL_MASK[k]);
    return product;
  endfunction

  // Shift-and-add multiply for the erasure tables, evaluated at elaboration only.
  // The mask form of gf_mul costs gigabytes in the Verilator constant folder.
  function automatic sym_t gf_product(input sym_t a, input sym_t b);
    sym_t column;
    sym_t product;
    column  = a;
    product = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) product ^= column;
      column = {column[SYM_W-2:0], 1'b0} ^ (column[SYM_W-1] ? GF_POLY[SYM_W-1:0] : '0);
    end
    return product;
  endfunction

  // Squaring is linear over GF(2)
  function automatic sym_t gf_sq(input sym_t a);
    sym_t result;
    for (int k = 0; k < SYM_W; k++) result[k] = ^(a & GF_SQ_MASK[k]);
    return result;
  endfunction

  function automatic sym_t gf_inv(input sym_t a);
    return GF_INV[a];
  endfunction

  // alpha^e for a constant exponent of either sign
  function automatic sym_t gf_alpha(input int e);
    int reduced;
    reduced = e % int'(FIELD_ORDER);
    if (reduced < 0) reduced += int'(FIELD_ORDER);
    return GF_EXP[reduced];
  endfunction

  // Codeword power of the symbol that device dev sends in beat 2c + half.
  // Data devices take powers 19 down to 4 in line byte order, and the check
  // symbols take 3 (beat 2c, device 8), 2 (2c, 9), 1 (2c+1, 8) and 0 (2c+1, 9).
  function automatic int unsigned sym_power(input int unsigned half, input int unsigned dev);
    if (dev < DATA_DEVICES) return CW_SYMBOLS - 1 - (DATA_DEVICES * half + dev);
    return CHECK_SYMBOLS - 1 - (2 * half + (dev - DATA_DEVICES));
  endfunction

  function automatic int unsigned power_dev(input int unsigned power);
    if (power >= CHECK_SYMBOLS) return (CW_SYMBOLS - 1 - power) % DATA_DEVICES;
    return DATA_DEVICES + (CHECK_SYMBOLS - 1 - power) % 2;
  endfunction

  function automatic int unsigned power_half(input int unsigned power);
    if (power >= CHECK_SYMBOLS) return (CW_SYMBOLS - 1 - power) / DATA_DEVICES;
    return (CHECK_SYMBOLS - 1 - power) / 2;
  endfunction

  // Bit offset of a codeword symbol in the 640-bit PHY word
  function automatic int unsigned phy_offset(input int unsigned codeword, input int unsigned power);
    return BEAT_W * (2 * codeword + power_half(power)) + SYM_W * power_dev(power);
  endfunction

  typedef logic [CW_SYMBOLS*SYM_W-1:0] cw_bits_t;
  typedef logic [CW_DATA_SYMBOLS*SYM_W-1:0] msg_bits_t;

  // Erasure constants per marked device: Y1 = alpha^power(half 0),
  // Y2 = alpha^power(half 1)
  typedef sym_t [DEV_CODES-1:0] dev_table_t;
  typedef logic [DEV_CODES-1:0][CW_SYMBOLS-1:0][SYM_W-1:0] dev_pos_table_t;
  typedef logic [DEV_CODES-1:0][CW_SYMBOLS-1:0] dev_mask_table_t;

  function automatic sym_t erase_locator(input int unsigned dev, input int unsigned half);
    return gf_alpha(int'(sym_power(half, dev)));
  endfunction

  // Y1 + Y2
  function automatic dev_table_t erase_sum_table();
    dev_table_t table_out;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      table_out[dev] = erase_locator(dev, 0) ^ erase_locator(dev, 1);
    end
    return table_out;
  endfunction

  // Y1 * Y2
  function automatic dev_table_t erase_product_table();
    dev_table_t table_out;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      table_out[dev] = gf_product(erase_locator(dev, 0), erase_locator(dev, 1));
    end
    return table_out;
  endfunction

  // 1 / (Y1 + Y2)
  function automatic dev_table_t erase_inv_sum_table();
    dev_table_t table_out;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      table_out[dev] = gf_inv(erase_locator(dev, 0) ^ erase_locator(dev, 1));
    end
    return table_out;
  endfunction

  // Y2 / (Y1 + Y2)
  function automatic dev_table_t erase_y2_ratio_table();
    dev_table_t table_out;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      table_out[dev] =
          gf_product(erase_locator(dev, 1), gf_inv(erase_locator(dev, 0) ^ erase_locator(dev, 1)));
    end
    return table_out;
  endfunction

  // 1 / ((X + Y1)(X + Y2)) for X = alpha^power
  function automatic dev_pos_table_t erase_inv_gamma_table();
    dev_pos_table_t table_out;
    sym_t x;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      for (int unsigned power = 0; power < CW_SYMBOLS; power++) begin
        x = gf_alpha(int'(power));
        table_out[dev][power] =
            gf_inv(gf_product(x ^ erase_locator(dev, 0), x ^ erase_locator(dev, 1)));
      end
    end
    return table_out;
  endfunction

  // (X + Y2) / (Y1 + Y2) for X = alpha^power
  function automatic dev_pos_table_t erase_slope_table();
    dev_pos_table_t table_out;
    sym_t x;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      for (int unsigned power = 0; power < CW_SYMBOLS; power++) begin
        x = gf_alpha(int'(power));
        table_out[dev][power] = gf_product(x ^ erase_locator(dev, 1),
                                           gf_inv(erase_locator(dev, 0) ^ erase_locator(dev, 1)));
      end
    end
    return table_out;
  endfunction

  // Positions of a marked device, one mask per half
  function automatic dev_mask_table_t erase_position_table(input int unsigned half);
    dev_mask_table_t table_out;
    table_out = '0;
    for (int unsigned dev = 0; dev < DEVICES; dev++) begin
      table_out[dev][sym_power(half, dev)] = 1'b1;
    end
    return table_out;
  endfunction

endpackage
