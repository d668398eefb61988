// Address map and requester tag
//
// Line addresses are split into column, rank, bank group, bank and row, with
// the bank bits XOR-ed with low row bits so strided traffic spreads over all
// banks.
module oxl_map
  import oxl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          oxl_req_if.map  req,
          oxl_desc_if.map desc,
          oxl_cfg_if.map  cfg
);

  function automatic desc_t map_line(input line_req_t request, input logic [2:0] id_lsb);
    logic [ROW_W-1:0] row;
    desc_t mapped;
    row = request.line[28:13];
    mapped.tag = request.tag;
    mapped.kind = request.kind;
    // An LSB past 5 reads zeros above the ID
    mapped.requester = REQ_W'({{REQ_W{1'b0}}, request.axi_id} >> id_lsb);
    mapped.rank = request.line[7] ^ row[0];
    mapped.bank = {request.line[10:8] ^ row[3:1], request.line[12:11] ^ row[5:4]};
    mapped.row = row;
    mapped.col = request.line[6:0];
    return mapped;
  endfunction

  // The map is a few XOR gates and a shift, and the host's request ports are
  // registered, so it passes straight into the scheduler's queue registers.
  assign desc.rd_valid = req.rd_valid;
  assign desc.wr_valid = req.wr_valid;
  assign desc.rd = map_line(req.rd, cfg.cfg.req_id_lsb);
  assign desc.wr = map_line(req.wr, cfg.cfg.req_id_lsb);

  // Clock and reset are left for the bound checker
  logic unused;
  assign unused = clk ^ rst_n;

endmodule
