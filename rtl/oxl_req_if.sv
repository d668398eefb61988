// Line requests from host to map
interface oxl_req_if;
  import oxl_pkg::*;

  logic      rd_valid;
  line_req_t rd;
  logic      wr_valid;
  line_req_t wr;

  modport host(output rd_valid, output rd, output wr_valid, output wr);
  modport map(input rd_valid, input rd, input wr_valid, input wr);
endinterface
