// Hammer management definitions
package oxl_refresh_pkg;

  import oxl_pkg::*;

  // Each submodule takes only the constants it needs
  /* verilator lint_off UNUSEDPARAM */

  // Frequent-row table
  localparam int unsigned FRT_ENTRIES = 16;
  localparam int unsigned FRT_COUNT_W = 12;
  localparam logic [FRT_COUNT_W-1:0] FRT_COUNT_MAX = '1;

  typedef struct packed {
    logic                   valid;
    logic [ROW_W-1:0]       row;
    logic [FRT_COUNT_W-1:0] count;
  } frt_entry_t;

  typedef struct packed {
    logic [FRT_COUNT_W-1:0]       spill;
    frt_entry_t [FRT_ENTRIES-1:0] entry;
  } frt_word_t;

  localparam int unsigned FRT_WORD_W = $bits(frt_word_t);

  // RAA counters, as wide as RAAMMT
  localparam int unsigned RAA_W = 10;

  // DRFM queue per rank
  localparam int unsigned DRFMQ_DEPTH = 4;

  /* verilator lint_on UNUSEDPARAM */

endpackage
