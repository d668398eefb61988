// Requester blacklist
//
// We count consecutive column grants to one requester. When the run reaches
// the threshold the requester is blacklisted, and the whole list clears
// every interval. A blacklisted requester only loses priority, so its
// requests still issue when nothing else is ready.
module oxl_sched_bl
  import oxl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             grant_valid,
    input logic [REQ_W-1:0] grant_requester,

    input logic        enable,
    input logic [ 7:0] threshold,
    input logic [15:0] interval,
    input logic        count_clear,

    output logic [REQUESTERS-1:0] blacklist,
    output logic [          15:0] blacklist_count
);

  logic [REQ_W-1:0] last_requester;
  logic [7:0] run;
  logic [7:0] run_next;
  logic [15:0] timer;
  logic interval_end;
  logic listing;

  assign run_next = (grant_requester != last_requester) ? 8'd1 : (&run) ? run : run + 8'd1;
  assign interval_end = timer >= interval;
  assign listing = enable && grant_valid && run_next >= threshold && !blacklist[grant_requester];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_requester <= '0;
      run <= '0;
      timer <= '0;
      blacklist <= '0;
      blacklist_count <= '0;
    end else begin
      if (grant_valid) begin
        last_requester <= grant_requester;
        run <= run_next;
      end

      timer <= interval_end ? '0 : timer + 16'd1;

      if (!enable || interval_end) blacklist <= '0;
      if (listing) blacklist[grant_requester] <= 1'b1;

      if (count_clear) begin
        blacklist_count <= 16'(listing);
      end else if (listing && !(&blacklist_count)) begin
        blacklist_count <= blacklist_count + 16'd1;
      end
    end
  end

endmodule
