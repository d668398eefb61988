// Maintenance requests from refresh to scheduler
interface oxl_maint_if #(
    parameter int unsigned NUM_RANKS = oxl_pkg::RANKS,
    parameter int unsigned NUM_BANKS = oxl_pkg::BANKS
);
  import oxl_pkg::*;

  maint_t [NUM_RANKS-1:0] req;
  logic   [NUM_BANKS-1:0] act_block;
  logic   [NUM_BANKS-1:0] close_block;

  // close_block is act_block without the table update of a recent ACT
  modport refresh(output req, output act_block, output close_block);
  modport sched(input req, input act_block, input close_block);
endinterface
