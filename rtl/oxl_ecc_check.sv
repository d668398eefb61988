// Line check over the four codeword lanes
module oxl_ecc_check
  import oxl_pkg::*;
(
    input  logic         [CODEWORDS-1:0][DEVICES-1:0] hits,
    input  logic         [CODEWORDS-1:0]              multi,
    input  logic         [CODEWORDS-1:0]              fail,
    input  logic                                      erase,
    input  logic         [    DEV_W-1:0]              erase_dev,
    input  logic                                      nonzero,
    input  logic                                      lost,
    output line_status_e                              status,
    output logic         [  DEVICES-1:0]              dev_mask
);

  logic [DEVICES-1:0] corrected;
  logic [DEVICES-1:0] marked;
  logic [DEVICES-1:0] others;
  logic               accept;

  function automatic logic at_most_one(input logic [DEVICES-1:0] bits);
    return (bits & (bits - DEVICES'(1))) == '0;
  endfunction

  always_comb begin
    corrected = '0;
    for (int unsigned c = 0; c < CODEWORDS; c++) begin
      corrected |= hits[c];
    end
    marked = '0;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      marked[d] = erase && (erase_dev == DEV_W'(d));
    end
    others = corrected & ~marked;

    // marked rank: the marked device plus one other device, the same in every
    // codeword; otherwise one device, or one symbol per codeword
    if (erase) begin
      accept = (fail == '0) && at_most_one(others);
    end else begin
      accept = (fail == '0) && (at_most_one(corrected) || (multi == '0));
    end

    if (lost) begin
      status = LS_POISONED;
    end else if (!nonzero) begin
      status = LS_CLEAN;
    end else if (accept) begin
      status = LS_CORRECTED;
    end else begin
      status = LS_POISONED;
    end
    dev_mask = lost ? '0 : corrected;
  end

endmodule
