// Rolling accumulated ACT (RAA) counters of one rank and its RFM request
//
// Every ACT adds one to its bank's counter, and every bank covered by a
// REFab, REFsb or RFM loses RAAIMT, stopping at zero. When a bank reaches
// RAAIMT we post a same-bank RFM for the bank set that holds the highest
// count, and a bank at RAAMMT takes no ACT until its count falls again.
module oxl_refresh_raa
  import oxl_pkg::*;
  import oxl_refresh_pkg::*;
#(
    parameter int unsigned BANK_GROUPS_P = BANK_GROUPS,
    parameter int unsigned BANKS_PER_GROUP_P = BANKS_PER_GROUP,
    localparam int unsigned BANKS_P = BANK_GROUPS_P * BANKS_PER_GROUP_P,
    localparam int unsigned IDX_W = (BANKS_P > 1) ? $clog2(BANKS_P) : 1,
    localparam int unsigned SET_W = (BANKS_PER_GROUP_P > 1) ? $clog2(BANKS_PER_GROUP_P) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               act,
    input  logic [  IDX_W-1:0] act_index,
    input  logic               refresh_all,
    input  logic               refresh_set,
    input  logic [  SET_W-1:0] refresh_set_index,
    input  logic               rfm_enable,
    input  logic [        7:0] raaimt,
    input  logic [  RAA_W-1:0] raammt,
    input  logic               rfm_done,
    output logic               rfm_valid,
    output logic               rfm_urgent,
    output logic [  SET_W-1:0] rfm_set,
    output logic [BANKS_P-1:0] act_block
);

  localparam int unsigned SETS = BANKS_PER_GROUP_P;
  localparam logic [RAA_W-1:0] RAA_MAX = '1;

  logic [RAA_W-1:0] imt;

  assign imt = RAA_W'(raaimt);

  // Counters
  logic [BANKS_P-1:0][RAA_W-1:0] raa_q;
  logic [BANKS_P-1:0]            at_imt_q;
  logic [BANKS_P-1:0]            at_mmt_q;

  for (genvar b = 0; b < BANKS_P; b++) begin : g_bank
    logic covered;
    logic hit;

    assign covered = refresh_all || (refresh_set && refresh_set_index == SET_W'(b % SETS));
    assign hit = act && act_index == IDX_W'(b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        raa_q[b] <= '0;
      end else if (covered) begin
        raa_q[b] <= (raa_q[b] > imt) ? raa_q[b] - imt : '0;
      end else if (hit && raa_q[b] != RAA_MAX) begin
        raa_q[b] <= raa_q[b] + RAA_W'(1);
      end
    end

    // Flags lag the counter by a cycle, which is harmless because two ACTs
    // to one bank are at least tRC apart.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        at_imt_q[b] <= 1'b0;
        at_mmt_q[b] <= 1'b0;
      end else begin
        at_imt_q[b] <= raa_q[b] >= imt;
        at_mmt_q[b] <= raa_q[b] >= raammt;
      end
    end
  end

  assign act_block = rfm_enable ? at_mmt_q : '0;

  // Highest count of each bank set
  logic [SETS-1:0][RAA_W-1:0] set_max_q;
  logic [SETS-1:0]            set_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_max_q <= '0;
    end else begin
      for (int s = 0; s < SETS; s++) begin
        logic [RAA_W-1:0] best;
        best = '0;
        for (int b = s; b < BANKS_P; b += SETS) begin
          if (raa_q[b] > best) best = raa_q[b];
        end
        set_max_q[s] <= best;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      set_block[s] = 1'b0;
      for (int b = s; b < BANKS_P; b += SETS) begin
        set_block[s] = set_block[s] | at_mmt_q[b];
      end
    end
  end

  // Set with the highest count, the lower set on a tie
  logic [SET_W-1:0] top_set;

  always_comb begin
    logic [RAA_W-1:0] best;
    best    = set_max_q[0];
    top_set = '0;
    for (int s = 1; s < SETS; s++) begin
      if (set_max_q[s] > best) begin
        best    = set_max_q[s];
        top_set = SET_W'(s);
      end
    end
  end

  // RFM request. The flags and set maxima still show the old counts in the
  // cycle after an RFM, so no new request is taken in that cycle.
  logic rfm_valid_q;
  logic rfm_done_q;
  logic [SET_W-1:0] rfm_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rfm_valid_q <= 1'b0;
      rfm_done_q  <= 1'b0;
      rfm_set_q   <= '0;
    end else begin
      rfm_done_q <= rfm_done;
      if (!rfm_enable || (rfm_valid_q && rfm_done)) begin
        rfm_valid_q <= 1'b0;
      end else if (!rfm_valid_q && !rfm_done_q && |at_imt_q) begin
        rfm_valid_q <= 1'b1;
        rfm_set_q   <= top_set;
      end
    end
  end

  assign rfm_valid  = rfm_valid_q;
  assign rfm_set    = rfm_set_q;
  assign rfm_urgent = rfm_valid_q && set_block[rfm_set_q];

endmodule
