// Oxlip-DMC top level
module oxl_top
  import oxl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,

    // AXI4 write address
    input  logic [AXI_ID_W-1:0]   s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [7:0]            s_axi_awlen,
    input  logic [2:0]            s_axi_awsize,
    input  logic [1:0]            s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [3:0]            s_axi_awcache,
    input  logic [2:0]            s_axi_awprot,
    input  logic [3:0]            s_axi_awqos,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // AXI4 write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // AXI4 write response
    output logic [AXI_ID_W-1:0]   s_axi_bid,
    output logic [1:0]            s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // AXI4 read address
    input  logic [AXI_ID_W-1:0]   s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [7:0]            s_axi_arlen,
    input  logic [2:0]            s_axi_arsize,
    input  logic [1:0]            s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [3:0]            s_axi_arcache,
    input  logic [2:0]            s_axi_arprot,
    input  logic [3:0]            s_axi_arqos,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // AXI4 read data
    output logic [AXI_ID_W-1:0]   s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [1:0]            s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [3:0]            pstrb,
    input  logic [2:0]            pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic                  irq,

    // PHY command slot 0 (row commands)
    output logic                  phy_cmd0_valid,
    output logic [3:0]            phy_cmd0_cmd,
    output logic [RANK_W-1:0]     phy_cmd0_rank,
    output logic [BANK_W-1:0]     phy_cmd0_bank,
    output logic [ROW_W-1:0]      phy_cmd0_row,
    output logic [COL_W-1:0]      phy_cmd0_col,
    output logic                  phy_cmd0_ap,
    output logic [PHASE_W-1:0]    phy_cmd0_phase,

    // PHY command slot 1 (column commands)
    output logic                  phy_cmd1_valid,
    output logic [3:0]            phy_cmd1_cmd,
    output logic [RANK_W-1:0]     phy_cmd1_rank,
    output logic [BANK_W-1:0]     phy_cmd1_bank,
    output logic [ROW_W-1:0]      phy_cmd1_row,
    output logic [COL_W-1:0]      phy_cmd1_col,
    output logic                  phy_cmd1_ap,
    output logic [PHASE_W-1:0]    phy_cmd1_phase,

    // PHY data
    output logic                  phy_wr_valid,
    output logic [PHY_DATA_W-1:0] phy_wr_data,
    input  logic                  phy_rd_valid,
    input  logic [PHY_DATA_W-1:0] phy_rd_data,
    input  logic                  phy_init_done
);

  oxl_req_if req_if ();
  oxl_desc_if desc_if ();
  oxl_wq_if wq_if ();
  oxl_bank_if bank_if ();
  oxl_cand_if cand_if ();
  oxl_issue_if issue_if ();
  oxl_maint_if maint_if ();
  oxl_ecc_if ecc_if ();
  oxl_scrub_if scrub_if ();
  oxl_cfg_if cfg_if ();

  // Host side
  oxl_host #(
      .ROB_DEPTH_P     (ROB_DEPTH),
      .WQ_DEPTH_P      (WQ_DEPTH),
      .AR_QUEUE_DEPTH_P(AR_QUEUE_DEPTH)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .phy_rd_valid (phy_rd_valid),
      .req          (req_if.host),
      .wq           (wq_if.host),
      .issue        (issue_if.host),
      .ecc          (ecc_if.host),
      .scrub        (scrub_if.host),
      .cfg          (cfg_if.host)
  );

  oxl_map u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req_if.map),
      .desc (desc_if.map),
      .cfg  (cfg_if.map)
  );

  // Command path
  oxl_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc_if.sched),
      .wq   (wq_if.sched),
      .maint(maint_if.sched),
      .bank (bank_if.sched),
      .cand (cand_if.sched),
      .issue(issue_if.rx),
      .cfg  (cfg_if.sched)
  );

  oxl_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .cand         (cand_if.timing),
      .bank         (bank_if.timing),
      .issue        (issue_if.tx),
      .cfg          (cfg_if.timing)
  );

  oxl_refresh u_refresh (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .maint        (maint_if.refresh),
      .issue        (issue_if.rx),
      .cfg          (cfg_if.refresh)
  );

  // Data path
  oxl_ecc u_ecc (
      .clk         (clk),
      .rst_n       (rst_n),
      .ecc         (ecc_if.ecc),
      .phy_wr_valid(phy_wr_valid),
      .phy_wr_data (phy_wr_data),
      .phy_rd_data (phy_rd_data),
      .cfg         (cfg_if.ecc)
  );

  oxl_scrub u_scrub (
      .clk  (clk),
      .rst_n(rst_n),
      .scrub(scrub_if.scrub),
      .mark (ecc_if.scrub),
      .cfg  (cfg_if.scrub)
  );

  oxl_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .regs   (cfg_if.regs)
  );

  // PHY command slots
  assign phy_cmd0_valid = issue_if.slot[0].valid;
  assign phy_cmd0_cmd   = issue_if.slot[0].cmd;
  assign phy_cmd0_rank  = issue_if.slot[0].rank;
  assign phy_cmd0_bank  = issue_if.slot[0].bank;
  assign phy_cmd0_row   = issue_if.slot[0].row;
  assign phy_cmd0_col   = issue_if.slot[0].col;
  assign phy_cmd0_ap    = issue_if.slot[0].ap;
  assign phy_cmd0_phase = issue_if.slot[0].phase;

  assign phy_cmd1_valid = issue_if.slot[1].valid;
  assign phy_cmd1_cmd   = issue_if.slot[1].cmd;
  assign phy_cmd1_rank  = issue_if.slot[1].rank;
  assign phy_cmd1_bank  = issue_if.slot[1].bank;
  assign phy_cmd1_row   = issue_if.slot[1].row;
  assign phy_cmd1_col   = issue_if.slot[1].col;
  assign phy_cmd1_ap    = issue_if.slot[1].ap;
  assign phy_cmd1_phase = issue_if.slot[1].phase;

  // Unused AXI attributes: exclusive accesses are served as normal ones
  logic unused_axi;
  assign unused_axi = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_arlock,
                        s_axi_arcache, s_axi_arprot, s_axi_arqos, pprot};

endmodule
