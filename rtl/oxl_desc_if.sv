// Mapped descriptors from map to scheduler
interface oxl_desc_if;
  import oxl_pkg::*;

  logic  rd_valid;
  desc_t rd;
  logic  wr_valid;
  desc_t wr;

  modport map(output rd_valid, output rd, output wr_valid, output wr);
  modport sched(input rd_valid, input rd, input wr_valid, input wr);
endinterface
