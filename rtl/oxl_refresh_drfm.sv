// DRFM pending registers, one row per bank
//
// A post sets its bank's register, which blocks ACTs to the bank until the
// DRFM issues. Each rank offers the DRFM of its lowest-numbered pending
// bank. When the DRFM issues, the register clears and leaves a return flag,
// which the table takes at the bank's next ACT to bring the row's entry back
// to the spillover count.
module oxl_refresh_drfm
  import oxl_pkg::*;
#(
    parameter int unsigned RANKS_P = RANKS,
    parameter int unsigned BANKS_PER_RANK_P = BANKS_PER_RANK,
    localparam int unsigned NUM_BANKS = RANKS_P * BANKS_PER_RANK_P,
    localparam int unsigned IDX_W = (BANKS_PER_RANK_P > 1) ? $clog2(BANKS_PER_RANK_P) : 1,
    localparam int unsigned FLAT_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             post_valid,
    input  logic [   FLAT_W-1:0]             post_flat,
    input  logic [    ROW_W-1:0]             post_row,
    input  logic                             drfm_valid,
    input  logic [   RANK_W-1:0]             drfm_rank,
    input  logic [   BANK_W-1:0]             drfm_bank,
    input  logic [   FLAT_W-1:0]             due_flat,
    input  logic                             due_take,
    output logic                             due_valid,
    output logic [    ROW_W-1:0]             due_row,
    output logic [NUM_BANKS-1:0]             pending,
    output logic                             merge,
    output logic [  RANKS_P-1:0]             req_valid,
    output logic [  RANKS_P-1:0][BANK_W-1:0] req_bank,
    output logic [  RANKS_P-1:0][ ROW_W-1:0] req_row
);

  logic [NUM_BANKS-1:0]            pending_q;
  logic [NUM_BANKS-1:0]            due_q;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_q;
  logic [NUM_BANKS-1:0]            done;
  logic [NUM_BANKS-1:0]            set;
  logic [NUM_BANKS-1:0]            take;

  // Register updates
  always_comb begin
    done = '0;
    set  = '0;
    take = '0;
    if (drfm_valid) begin
      done[FLAT_W'(drfm_rank)*FLAT_W'(BANKS_PER_RANK_P)+FLAT_W'(IDX_W'(drfm_bank))] = 1'b1;
    end
    done &= pending_q;
    if (post_valid) set[post_flat] = 1'b1;
    if (due_take) take[due_flat] = 1'b1;
  end

  assign merge = post_valid && pending_q[post_flat] && !done[post_flat];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      due_q     <= '0;
    end else begin
      pending_q <= (pending_q & ~done) | set;
      due_q     <= (due_q & ~take) | done;
    end
  end

  // A merged post leaves the register's row as it is
  always_ff @(posedge clk) begin
    if (post_valid && !merge) row_q[post_flat] <= post_row;
  end

  assign pending   = pending_q;
  assign due_valid = due_q[due_flat];
  assign due_row   = row_q[due_flat];

  // Lowest-numbered pending bank of each rank. A bank whose DRFM is on the
  // broadcast is left out, so the registered choice is always still pending.
  for (genvar r = 0; r < RANKS_P; r++) begin : g_rank
    logic [BANKS_PER_RANK_P-1:0] avail;
    logic [BANKS_PER_RANK_P-1:0] first;
    logic [           IDX_W-1:0] index;
    logic [           ROW_W-1:0] row;

    assign avail = pending_q[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P] &
        ~done[r*BANKS_PER_RANK_P+:BANKS_PER_RANK_P];
    assign first = avail & ~(avail - BANKS_PER_RANK_P'(1));

    always_comb begin
      index = '0;
      row   = '0;
      for (int b = 0; b < BANKS_PER_RANK_P; b++) begin
        index |= first[b] ? IDX_W'(b) : '0;
        row |= first[b] ? row_q[r*BANKS_PER_RANK_P+b] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_valid[r] <= 1'b0;
        req_bank[r]  <= '0;
        req_row[r]   <= '0;
      end else begin
        req_valid[r] <= |avail;
        req_bank[r]  <= BANK_W'(index);
        req_row[r]   <= row;
      end
    end
  end

endmodule
