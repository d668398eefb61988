// Per-bank state and counters of the timing unit
//
// Each bank keeps its open flag, its open row and five counters: ACT, the
// refresh-type commands, CAS (tRCD), explicit PRE, and the extra bound on a
// RD with auto-precharge after a WR. State and counters hold every command up
// to the previous cycle's broadcast, and the outputs add the current one.
// Reset leaves the bank open with an unknown row, because the DRAM keeps its
// state across a controller reset, so only a PRE is legal until the next ACT.
module oxl_timing_bank
  import oxl_pkg::*;
  import oxl_timing_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Broadcast commands that touch this bank (slot 0, slot 1)
    input logic    [SLOTS-1:0] hit,
    input logic                row_open,
    input logic                row_close,
    input logic                col_close,
    input logic    [ROW_W-1:0] open_row,
    input effect_t [SLOTS-1:0] act_effect,
    input effect_t [SLOTS-1:0] ref_effect,
    input effect_t [SLOTS-1:0] pre_effect,
    input effect_t             cas_effect,
    input effect_t             aprd_effect,

    // State including this cycle's broadcast
    output logic                 open_now,
    output logic                 known_now,
    output logic     [ROW_W-1:0] row_now,
    output ph_mask_t             act_mask,
    output ph_mask_t             ref_mask,
    output ph_mask_t             cas_mask,
    output ph_mask_t             pre_mask,
    output ph_mask_t             aprd_mask,
    output logic                 expired
);

  localparam int unsigned ACT_W = 12;
  localparam int unsigned PRE_W = 10;
  localparam int unsigned CAS_W = 8;

  logic             open_q;
  logic             known_q;
  logic [ROW_W-1:0] row_q;
  logic [      4:0] counter_expired;

  // Open row
  always_comb begin
    open_now  = open_q;
    known_now = known_q;
    row_now   = row_q;
    if (hit[0] && row_open) begin
      open_now  = 1'b1;
      known_now = 1'b1;
      row_now   = open_row;
    end else if ((hit[0] && row_close) || (hit[1] && col_close)) begin
      open_now = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b1;
      known_q <= 1'b0;
      row_q   <= '0;
    end else begin
      open_q  <= open_now;
      known_q <= known_now;
      row_q   <= row_now;
    end
  end

  // Counters
  oxl_timing_cnt #(
      .W      (ACT_W),
      .SOURCES(SLOTS)
  ) u_act (
      .clk    (clk),
      .rst_n  (rst_n),
      .hit    (hit),
      .effect (act_effect),
      .mask   (act_mask),
      .expired(counter_expired[0])
  );

  oxl_timing_cnt #(
      .W      (ACT_W),
      .SOURCES(SLOTS)
  ) u_ref (
      .clk    (clk),
      .rst_n  (rst_n),
      .hit    (hit),
      .effect (ref_effect),
      .mask   (ref_mask),
      .expired(counter_expired[1])
  );

  oxl_timing_cnt #(
      .W      (PRE_W),
      .SOURCES(SLOTS)
  ) u_pre (
      .clk    (clk),
      .rst_n  (rst_n),
      .hit    (hit),
      .effect (pre_effect),
      .mask   (pre_mask),
      .expired(counter_expired[2])
  );

  oxl_timing_cnt #(
      .W      (CAS_W),
      .SOURCES(1)
  ) u_cas (
      .clk    (clk),
      .rst_n  (rst_n),
      .hit    (hit[0]),
      .effect (cas_effect),
      .mask   (cas_mask),
      .expired(counter_expired[3])
  );

  oxl_timing_cnt #(
      .W      (PRE_W),
      .SOURCES(1)
  ) u_aprd (
      .clk    (clk),
      .rst_n  (rst_n),
      .hit    (hit[1]),
      .effect (aprd_effect),
      .mask   (aprd_mask),
      .expired(counter_expired[4])
  );

  assign expired = &counter_expired;

endmodule
