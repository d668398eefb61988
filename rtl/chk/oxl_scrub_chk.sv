// Checks for scrub, records and marking
module oxl_scrub_chk
  import oxl_pkg::*;
#(
    parameter int unsigned REC_DEPTH = 16,
    parameter int unsigned DEMAND_DEPTH = 8,
    localparam int unsigned REC_PTR_W = $clog2(REC_DEPTH) + 1,
    localparam int unsigned DEMAND_PTR_W = $clog2(DEMAND_DEPTH) + 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               sreq_valid,
    input logic [ LINE_ADDR_W-1:0]            sreq_line,
    input logic                               sreq_ready,
    input logic [   REC_PTR_W-1:0]            rec_used,
    input logic                               rec_pop,
    input logic [   REC_PTR_W-1:0]            rec_room,
    input logic [             2:0]            rec_accepted,
    input logic [             2:0]            rec_dropped,
    input logic [DEMAND_PTR_W-1:0]            demand_used,
    input logic                               demand_push,
    input logic                               demand_pop,
    input logic [       RANKS-1:0]            mark_valid,
    input logic [       RANKS-1:0][DEV_W-1:0] mark_dev,
    input logic                               poisoned_marked,
    input logic                               second_valid,
    input logic [     DEVICES-1:0]            second_mask
);

  // FIFO occupancy
  a_rec_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_used) <= REC_DEPTH);

  a_rec_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> (rec_used != '0));

  // Records are dropped only when the room after the pop has been taken
  a_rec_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_dropped != '0) |-> (REC_PTR_W'(rec_accepted) == rec_room));

  a_rec_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) REC_PTR_W'(rec_accepted) <= rec_room);

  a_demand_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(demand_used) <= DEMAND_DEPTH);

  a_demand_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) demand_pop |-> (demand_used != '0));

  a_demand_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    demand_push |-> (32'(demand_used) < DEMAND_DEPTH));

  // Scrub request handshake
  a_sreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (sreq_valid && !sreq_ready) |=> sreq_valid);

  a_sreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (sreq_valid && !sreq_ready) |=> $stable(
      sreq_line
  ));

  // Marks name a real device
  for (genvar rank = 0; rank < RANKS; rank++) begin : g_mark
    a_mark_device :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[rank] |-> (32'(mark_dev[rank]) < DEVICES));
  end

  // A SECOND_DEV record without devices comes from a poisoned marked line
  a_second_from_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_valid && (second_mask == '0) |-> $past(
      poisoned_marked, 2
  ));

endmodule

bind oxl_scrub oxl_scrub_chk #(
    .REC_DEPTH   (REC_DEPTH),
    .DEMAND_DEPTH(DEMAND_DEPTH)
) u_scrub_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sreq_valid     (scrub.sreq_valid),
    .sreq_line      (scrub.sreq_line),
    .sreq_ready     (scrub.sreq_ready),
    .rec_used       (rec_used),
    .rec_pop        (u_rec.do_pop),
    .rec_room       (u_rec.room),
    .rec_accepted   (u_rec.accepted),
    .rec_dropped    (u_rec.dropped),
    .demand_used    (demand_used),
    .demand_push    (demand_push),
    .demand_pop     (demand_pop),
    .mark_valid     (mark_valid),
    .mark_dev       (mark_dev),
    .poisoned_marked(rep_poisoned_marked),
    .second_valid   (second_valid),
    .second_mask    (second_rec.dev_mask)
);
