// Host and scrub: scrub requests, line reports, error events
interface oxl_scrub_if;
  import oxl_pkg::*;

  // scrub to host
  logic                   sreq_valid;
  logic [LINE_ADDR_W-1:0] sreq_line;
  logic                   sreq_ready;

  // host to scrub
  logic         rep_valid;
  line_report_t rep;
  logic [1:0]   ev_valid;
  err_record_t [1:0] ev;

  modport host(input sreq_valid, input sreq_line, output sreq_ready, output rep_valid, output rep,
               output ev_valid, output ev);
  modport scrub(output sreq_valid, output sreq_line, input sreq_ready, input rep_valid, input rep,
                input ev_valid, input ev);
endinterface
