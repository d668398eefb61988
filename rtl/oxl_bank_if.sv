// Bank state and readiness from timing to scheduler
interface oxl_bank_if #(
    parameter int unsigned NUM_BANKS = oxl_pkg::BANKS
);
  import oxl_pkg::*;

  // The scheduler keeps its own copy of bank state from the broadcast, so only the bound checkers
  // read these
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0]            open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0]            act_ok;
  logic [NUM_BANKS-1:0]            rd_ok;
  logic [NUM_BANKS-1:0]            wr_ok;
  logic [NUM_BANKS-1:0]            pre_ok;
  logic                            idle;

  modport timing(output open, output row, output act_ok, output rd_ok, output wr_ok, output pre_ok,
                 output idle);
  modport sched(input open, input row, input act_ok, input rd_ok, input wr_ok, input pre_ok,
                input idle);
endinterface
