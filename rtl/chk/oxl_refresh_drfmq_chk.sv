// Checks for the DRFM queue
module oxl_refresh_drfmq_chk
  import oxl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push,
    input logic                           pop,
    input logic                           accept,
    input logic                           drop,
    input logic                           full,
    input logic                           head_valid,
    input logic [  DEPTH-1:0]             valid,
    input logic [  DEPTH-1:0][BANK_W-1:0] bank,
    input logic [  DEPTH-1:0][ ROW_W-1:0] row,
    input logic [COUNT_W-1:0]             count
);

  logic unique_ok;

  always_comb begin
    unique_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (valid[i] && valid[j] && bank[i] == bank[j] && row[i] == row[j]) unique_ok = 1'b0;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == $countones(valid));

  a_head_when_used :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> full && push && !accept);

  a_entries_unique :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok)
  else $error("DRFM queue holds one bank and row twice");

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("DRFM queue popped while empty");

endmodule

bind oxl_refresh_drfmq oxl_refresh_drfmq_chk #(
    .DEPTH(DEPTH)
) u_drfmq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .accept    (accept),
    .drop      (drop),
    .full      (full),
    .head_valid(head_valid),
    .valid     (valid_q),
    .bank      (bank_q),
    .row       (row_q),
    .count     (count_q)
);
