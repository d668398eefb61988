// Error record FIFO
//
// Several units can report an error in the same cycle, so this FIFO takes up
// to SOURCES records a cycle. Valid sources are packed in source order into
// consecutive entries from the write pointer. The records of a cycle see the
// room left after that cycle's pop, so a pop on a full FIFO frees an entry for
// them. Sources that find no room are dropped, counted and set the overflow
// flag, and a pop request clears the flag even when the FIFO is empty.
module oxl_scrub_rec
  import oxl_pkg::*;
#(
    parameter  int unsigned SOURCES = 5,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W = $clog2(SOURCES + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [SOURCES-1:0] wr_valid,
    input  err_record_t [SOURCES-1:0] wr_rec,
    input  logic                      pop,
    input  logic                      cnt_clear,
    output logic                      head_valid,
    output err_record_t               head,
    output logic                      overflow,
    output logic        [       15:0] drop_count,
    output logic                      drop_event,
    output logic        [  PTR_W-1:0] used
);

  localparam int unsigned INDEX_W = PTR_W - 1;

  err_record_t               entry_q      [  DEPTH];
  logic        [INDEX_W-1:0] wr_index_q;
  logic        [INDEX_W-1:0] rd_index_q;
  logic        [  PTR_W-1:0] free_q;
  logic                      overflow_q;
  logic        [COUNT_W-1:0] dropped_q;
  logic        [       15:0] drop_count_q;

  // Packing offsets against the free count
  logic        [  PTR_W-1:0] offset       [SOURCES];
  logic        [SOURCES-1:0] accept;
  logic        [COUNT_W-1:0] accepted;
  logic        [COUNT_W-1:0] dropped;
  logic                      empty;
  logic                      do_pop;
  logic        [  PTR_W-1:0] room;

  assign empty  = (free_q == PTR_W'(DEPTH));
  assign do_pop = pop && !empty;
  assign room   = free_q + PTR_W'(do_pop);
  assign used   = PTR_W'(DEPTH) - free_q;

  always_comb begin
    logic [PTR_W-1:0] position;
    position = '0;
    accepted = '0;
    dropped  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      offset[source] = position;
      accept[source] = wr_valid[source] && (position < room);
      if (wr_valid[source]) begin
        position = position + 1'b1;
      end
      if (accept[source]) begin
        accepted = accepted + 1'b1;
      end else if (wr_valid[source]) begin
        dropped = dropped + 1'b1;
      end
    end
  end

  // Entry writes
  //
  // On a pop of a full FIFO the first record is written into the entry that
  // the pop frees. The head still reads the old record in that cycle, which
  // holds only because the entries are flops.
  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (accept[source]) begin
        entry_q[wr_index_q+INDEX_W'(offset[source])] <= wr_rec[source];
      end
    end
  end

  // Pointers and overflow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_index_q <= '0;
      rd_index_q <= '0;
      free_q     <= PTR_W'(DEPTH);
      overflow_q <= 1'b0;
    end else begin
      wr_index_q <= wr_index_q + INDEX_W'(accepted);
      free_q <= free_q - PTR_W'(accepted) + PTR_W'(do_pop);
      if (do_pop) begin
        rd_index_q <= rd_index_q + 1'b1;
      end

      if (dropped != '0) begin
        overflow_q <= 1'b1;
      end else if (pop) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // The drop count is added a cycle later to keep the add off the packing path.
  logic [16:0] drop_sum;

  assign drop_sum = {1'b0, (cnt_clear ? 16'd0 : drop_count_q)} + 17'(dropped_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_q    <= '0;
      drop_count_q <= '0;
    end else begin
      dropped_q <= dropped;
      if (drop_sum[16]) begin
        drop_count_q <= '1;
      end else begin
        drop_count_q <= drop_sum[15:0];
      end
    end
  end

  assign head_valid = !empty;
  assign head       = empty ? '0 : entry_q[rd_index_q];
  assign overflow   = overflow_q;
  assign drop_count = drop_count_q;
  assign drop_event = (dropped != '0);

endmodule
