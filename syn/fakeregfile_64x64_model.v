// Gate-level simulation model of the ASAP7 fakeregfile_64x64 macro (Liberty pin names)
`timescale 1ns / 10ps

// The module must carry the macro's name, and the file name says it is a model
/* verilator lint_off DECLFILENAME */

module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  localparam DEPTH = 64;

  reg     [63:0] mem  [0:DEPTH-1];
  integer        word;

  // Write port
  //
  // An unknown enable or address may have hit any word, so every word is made
  // unknown. Nothing is initialized, so the array starts unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {64{1'bx}};
      end
    end
  end

  // Read port
  //
  // The output holds between reads. A read of the word being written in the
  // same cycle returns unknown data, because the macro does not define it. The
  // compare takes the write port as sampled on rclk, so it assumes that both
  // clocks are one net, as in oxl_ram_1r1w.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && (raddr_in == waddr_in || ^waddr_in === 1'bx)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */
