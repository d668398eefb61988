// Refresh unit against its m07 copy at one rank of two banks
//
// Both copies see the same free inputs and start from free register values.
// rst_n is free, except that every low run, the first one from cycle 0
// included, lasts at least RESET_CYCLES cycles, the minimum of the interface
// specification. Every output must match in every cycle with rst_n high.
module oxl_refresh_miter
  import oxl_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     phy_init_done,
    input issue_t     [SLOTS-1:0]   slot,
    input cfg_t                     cfg_in,
    input timing_t                  tim_in,
    input cfg_pulse_t               pulse_in,
    input logic                     commit_req
);

  localparam int unsigned RANKS_FV = 1;
  localparam int unsigned GROUPS_FV = 1;
  localparam int unsigned PER_GROUP_FV = 2;
  localparam int unsigned BANKS_FV = RANKS_FV * GROUPS_FV * PER_GROUP_FV;

  // Reset runs of the minimum length. The harness counters start known, so
  // the first cycle counts as the start of a reset run.
  logic [2:0] low_run_q = '0;
  logic       high_q = 1'b0;

  always_ff @(posedge clk) begin
    high_q <= rst_n;
    if (rst_n) low_run_q <= '0;
    else if (low_run_q != 3'(RESET_CYCLES)) low_run_q <= low_run_q + 3'd1;
  end

  always_comb begin
    if (rst_n && !high_q) assume (low_run_q == 3'(RESET_CYCLES));
  end

  // Two copies
  oxl_maint_if #(
      .NUM_RANKS(RANKS_FV),
      .NUM_BANKS(BANKS_FV)
  ) maint_gold ();
  oxl_maint_if #(
      .NUM_RANKS(RANKS_FV),
      .NUM_BANKS(BANKS_FV)
  ) maint_mutant ();
  oxl_issue_if issue_gold ();
  oxl_issue_if issue_mutant ();
  oxl_cfg_if cfg_gold ();
  oxl_cfg_if cfg_mutant ();

  assign issue_gold.slot    = slot;
  assign issue_mutant.slot  = slot;
  assign cfg_gold.cfg       = cfg_in;
  assign cfg_mutant.cfg     = cfg_in;
  assign cfg_gold.tim       = tim_in;
  assign cfg_mutant.tim     = tim_in;
  assign cfg_gold.pulse     = pulse_in;
  assign cfg_mutant.pulse   = pulse_in;
  assign cfg_gold.commit_req   = commit_req;
  assign cfg_mutant.commit_req = commit_req;

  oxl_refresh #(
      .RANKS_P          (RANKS_FV),
      .BANK_GROUPS_P    (GROUPS_FV),
      .BANKS_PER_GROUP_P(PER_GROUP_FV)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .maint        (maint_gold),
      .issue        (issue_gold),
      .cfg          (cfg_gold)
  );

  oxl_refresh_m07 #(
      .RANKS_P          (RANKS_FV),
      .BANK_GROUPS_P    (GROUPS_FV),
      .BANKS_PER_GROUP_P(PER_GROUP_FV)
  ) u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .phy_init_done(phy_init_done),
      .maint        (maint_mutant),
      .issue        (issue_mutant),
      .cfg          (cfg_mutant)
  );

  // Outputs
  always_comb begin
    if (rst_n) begin
      assert (maint_gold.req == maint_mutant.req);
      assert (maint_gold.act_block == maint_mutant.act_block);
      assert (maint_gold.close_block == maint_mutant.close_block);
      assert (cfg_gold.refresh_st == cfg_mutant.refresh_st);
    end
  end
endmodule
