// Error event queue toward scrub, several pushes and one pop a cycle
module oxl_host_evq
  import oxl_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned PUSHES = 2,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned DROP_W = $clog2(PUSHES + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [PUSHES-1:0] push_valid,
    input  err_record_t [PUSHES-1:0] push_rec,
    output logic                     out_valid,
    output err_record_t              out_rec,
    output logic        [ CNT_W-1:0] free_count,
    output logic                     dropped,
    output logic        [DROP_W-1:0] drop_count
);

  err_record_t              mem    [ DEPTH];
  logic        [ PTR_W-1:0] rd_ptr;
  logic        [ PTR_W-1:0] wr_ptr;
  logic        [ CNT_W-1:0] count;
  logic        [ CNT_W-1:0] room;
  logic        [ CNT_W-1:0] offset [PUSHES];
  logic        [PUSHES-1:0] keep;
  logic        [ CNT_W-1:0] kept;
  logic                     pop;

  assign pop = (count != '0);
  assign out_valid = pop;
  assign out_rec = mem[rd_ptr];
  assign free_count = CNT_W'(DEPTH) - count;
  assign room = free_count + CNT_W'(pop);

  // Pushes are packed in port order behind the tail
  always_comb begin
    kept = '0;
    for (int i = 0; i < PUSHES; i++) begin
      offset[i] = kept;
      keep[i]   = push_valid[i] && (kept < room);
      if (keep[i]) kept = kept + 1'b1;
    end
  end

  assign dropped = |(push_valid & ~keep);
  assign drop_count = DROP_W'($countones(push_valid & ~keep));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      rd_ptr <= rd_ptr + PTR_W'(pop);
      wr_ptr <= wr_ptr + PTR_W'(kept);
      count  <= count + kept - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PUSHES; i++) begin
      if (keep[i]) mem[wr_ptr+PTR_W'(offset[i])] <= push_rec[i];
    end
  end

endmodule
