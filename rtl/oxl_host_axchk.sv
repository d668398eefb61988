// AXI burst legality check and start line
module oxl_host_axchk
  import oxl_pkg::*;
(
    input  logic [ AXI_ADDR_W-1:0] addr,
    input  logic [            7:0] len,
    input  logic [            2:0] size,
    input  logic [            1:0] burst,
    output logic [            1:0] resp,
    output logic [LINE_ADDR_W-1:0] line,
    output logic [            5:0] wrap_mask
);

  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [2:0] SIZE_LINE = 3'd6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [8:0] LAST_PAGE_LINE = 9'd63;

  logic [8:0] incr_end;
  logic       wrap_len_ok;
  logic       slverr;
  logic       decerr;

  assign incr_end = {3'd0, addr[11:6]} + {1'b0, len};
  assign wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);

  always_comb begin
    slverr = (size != SIZE_LINE);
    if (burst == BURST_INCR) begin
      if (incr_end > LAST_PAGE_LINE) slverr = 1'b1;
    end else if (burst == BURST_WRAP) begin
      if (!wrap_len_ok) slverr = 1'b1;
    end else begin
      slverr = 1'b1;
    end
  end

  // Bursts never cross 4 KB, so the start line decides DECERR
  assign decerr = |addr[AXI_ADDR_W-1:LINE_ADDR_W+6];
  assign resp = slverr ? RESP_SLVERR : (decerr ? RESP_DECERR : RESP_OKAY);
  assign line = addr[LINE_ADDR_W+5:6];
  assign wrap_mask = (burst == BURST_WRAP) ? {2'b00, len[3:0]} : 6'h3f;

  logic unused_offset;
  assign unused_offset = ^addr[5:0];

endmodule
