// DRFM queue of one rank
//
// Posts from the table and the sampler wait here for their turn on the
// maintenance port. A post for a bank and row already queued is merged into
// that entry. A post that finds the queue full is dropped and reported, and
// the head is offered until its DRFM appears on the broadcast.
module oxl_refresh_drfmq
  import oxl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [BANK_W-1:0] push_bank,
    input  logic [ ROW_W-1:0] push_row,
    input  logic              pop,
    output logic              head_valid,
    output logic [BANK_W-1:0] head_bank,
    output logic [ ROW_W-1:0] head_row,
    output logic              full,
    output logic              drop
);

  logic [  DEPTH-1:0]             valid_q;
  logic [  DEPTH-1:0][BANK_W-1:0] bank_q;
  logic [  DEPTH-1:0][ ROW_W-1:0] row_q;
  logic [  PTR_W-1:0]             head_q;
  logic [  PTR_W-1:0]             tail_q;
  logic [COUNT_W-1:0]             count_q;

  // Merge with a queued entry
  logic [  DEPTH-1:0]             same;
  logic                           merge;
  logic                           accept;
  logic                           take_pop;

  for (genvar i = 0; i < DEPTH; i++) begin : g_same
    assign same[i] = valid_q[i] && bank_q[i] == push_bank && row_q[i] == push_row;
  end

  assign merge      = |same;
  assign full       = (count_q == COUNT_W'(DEPTH));
  assign take_pop   = pop && head_valid;
  assign accept     = push && !merge && (!full || take_pop);
  assign drop       = push && !merge && full && !take_pop;
  assign head_valid = valid_q[head_q];
  assign head_bank  = bank_q[head_q];
  assign head_row   = row_q[head_q];

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (take_pop) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_ptr(head_q);
      end
      if (accept) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= next_ptr(tail_q);
      end
      count_q <= count_q + COUNT_W'(accept) - COUNT_W'(take_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      bank_q[tail_q] <= push_bank;
      row_q[tail_q]  <= push_row;
    end
  end

endmodule
