// Finalists from scheduler to timing, and their results
interface oxl_cand_if #(
    parameter int unsigned NUM_RANKS = oxl_pkg::RANKS
);
  import oxl_pkg::*;

  cand_t [NUM_RANKS-1:0][FIN_PER_RANK-1:0] fin;
  // The scheduler tracks results from the issue broadcast, so only the bound checkers read these
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [NUM_RANKS-1:0][FIN_PER_RANK-1:0] issued;
  logic  [NUM_RANKS-1:0][FIN_PER_RANK-1:0] rejected;
  /* verilator lint_on UNUSEDSIGNAL */

  modport sched(output fin, input issued, input rejected);
  modport timing(input fin, output issued, output rejected);
endinterface
