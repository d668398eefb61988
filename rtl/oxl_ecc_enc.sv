// RS(20,16) write-path encoder, one line per cycle
module oxl_ecc_enc
  import oxl_pkg::*;
  import oxl_gf_pkg::*;
  import oxl_ecc_pkg::*;
(
    input  logic                  clk,
    input  logic                  enc_valid,
    input  logic [    LINE_W-1:0] enc_data,
    output logic                  phy_wr_valid,
    output logic [PHY_DATA_W-1:0] phy_wr_data
);

  logic [PHY_DATA_W-1:0] word;

  always_comb begin
    word = '0;
    for (int unsigned c = 0; c < CODEWORDS; c++) begin
      msg_bits_t message;

      // data symbols in place, parity as a constant matrix product
      for (int unsigned p = CHECK_SYMBOLS; p < CW_SYMBOLS; p++) begin
        message[SYM_W*(p-CHECK_SYMBOLS)+:SYM_W] =
            enc_data[SYM_W*(CW_DATA_SYMBOLS*c+CW_SYMBOLS-1-p)+:SYM_W];
        word[phy_offset(c, p)+:SYM_W] = message[SYM_W*(p-CHECK_SYMBOLS)+:SYM_W];
      end
      for (int unsigned j = 0; j < CHECK_SYMBOLS; j++) begin
        for (int unsigned k = 0; k < SYM_W; k++) begin
          word[phy_offset(c, j)+k] = ^(message & RS_PARITY_MASK[j][k]);
        end
      end
    end
  end

  // Last stage of the write-data pipeline, which holds no reset, so a WR
  // issued just before reset still gets its data
  always_ff @(posedge clk) begin
    phy_wr_valid <= enc_valid;
  end

  always_ff @(posedge clk) begin
    if (enc_valid) begin
      phy_wr_data <= word;
    end
  end

endmodule
