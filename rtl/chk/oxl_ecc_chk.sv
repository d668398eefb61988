// Checks for the ECC unit
module oxl_ecc_chk
  import oxl_pkg::*;
  import oxl_ecc_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   enc_valid,
    input logic                                   phy_wr_valid,
    input logic                                   ret_valid,
    input ret_info_t                              ret,
    input logic      [      RANKS-1:0]            mark_valid,
    input logic      [      RANKS-1:0][DEV_W-1:0] mark_dev,
    input logic                                   dec_valid,
    input dec_out_t                               dec,
    input logic                                   take_fast,
    input logic                                   take_slow,
    input logic                                   busy,
    input logic      [SLOW_STAGES-1:0]            slow_valid
);

  localparam int unsigned DEPTH = SLOW_STAGES + 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Encoder
  a_enc_latency :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid |=> phy_wr_valid);

  a_enc_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !enc_valid |=> !phy_wr_valid);

  // Routing
  a_fast_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take_fast |-> !busy);

  a_one_line_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_fast && slow_valid[SLOW_STAGES-1]));

  a_fast_latency :
  assert property (@(posedge clk) disable iff (!rst_n) take_fast |=> dec_valid);

  a_slow_latency :
  assert property (@(posedge clk) disable iff (!rst_n) take_slow |-> ##(SLOW_STAGES+1) dec_valid);

  // Outcomes
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid |-> (dec.status inside {LS_CLEAN, LS_CORRECTED, LS_POISONED}));

  a_lost_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && dec.lost |-> (dec.status == LS_POISONED) && (dec.dev_mask == '0));

  a_clean_no_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && (dec.status == LS_CLEAN) |-> (dec.dev_mask == '0));

  a_corrected_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && (dec.status == LS_CORRECTED) |-> (dec.dev_mask != '0));

  a_no_unknown_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dec_valid, phy_wr_valid}));

  for (genvar r = 0; r < RANKS; r++) begin : g_mark
    a_mark_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && (ret.rank == RANK_W'(r)) && mark_valid[r] |-> (32'(mark_dev[r]) < DEVICES));
  end

  // Line data and the lost flag on entry are checked by the testbench.
  logic unused_fields;
  assign unused_fields = ^{ret.lost, dec.data};

  // Lines leave once each, in arrival order
  logic [  DEPTH-1:0][TAG_W:0] order_tag;
  logic [COUNT_W-1:0]          order_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count <= '0;
    end else begin
      logic [  DEPTH-1:0][TAG_W:0] next_tag;
      logic [COUNT_W-1:0]          next_count;
      next_tag   = order_tag;
      next_count = order_count;
      if (dec_valid && next_count != '0) begin
        next_tag   = next_tag >> (TAG_W + 1);
        next_count = next_count - 1'b1;
      end
      if (ret_valid && 32'(next_count) < DEPTH) begin
        next_tag[next_count] = {ret.rank, ret.tag};
        next_count           = next_count + 1'b1;
      end
      order_tag   <= next_tag;
      order_count <= next_count;
    end
  end

  a_order_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> (order_count != '0));

  a_order_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && (order_count != '0) |-> (order_tag[0] == {dec.rank, dec.tag}));

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) < DEPTH);

endmodule

bind oxl_ecc oxl_ecc_chk u_ecc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enc_valid   (ecc.enc_valid),
    .phy_wr_valid(phy_wr_valid),
    .ret_valid   (ecc.ret_valid),
    .ret         (ecc.ret),
    .mark_valid  (ecc.mark_valid),
    .mark_dev    (ecc.mark_dev),
    .dec_valid   (ecc.dec_valid),
    .dec         (ecc.dec),
    .take_fast   (u_dec.take_fast),
    .take_slow   (u_dec.take_slow),
    .busy        (u_dec.busy),
    .slow_valid  (u_dec.slow_valid)
);
