// ECC unit: write-path encoder and read-path decoder
module oxl_ecc
  import oxl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           oxl_ecc_if.ecc                  ecc,
    output logic                           phy_wr_valid,
    output logic          [PHY_DATA_W-1:0] phy_wr_data,
    input  logic          [PHY_DATA_W-1:0] phy_rd_data,
           oxl_cfg_if.ecc                  cfg
);

  oxl_ecc_enc u_enc (
      .clk         (clk),
      .enc_valid   (ecc.enc_valid),
      .enc_data    (ecc.enc_data),
      .phy_wr_valid(phy_wr_valid),
      .phy_wr_data (phy_wr_data)
  );

  oxl_ecc_dec u_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .ret_valid    (ecc.ret_valid),
      .ret          (ecc.ret),
      .rd_data      (phy_rd_data),
      .mark_valid   (ecc.mark_valid),
      .mark_dev     (ecc.mark_dev),
      .dec_valid    (ecc.dec_valid),
      .dec          (ecc.dec),
      .dec_rob_sel  (ecc.dec_rob_sel),
      .dec_merge_sel(ecc.dec_merge_sel)
  );

  // The code has no run-time options.
  cfg_t unused_cfg;
  assign unused_cfg = cfg.cfg;

endmodule
