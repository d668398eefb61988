// Hammer management definitions
package oxl_refresh_pkg;

  import oxl_pkg::*;

  // Each submodule takes only the constants it needs
  /* verilator lint_off UNUSEDPARAM */

  // Frequent-row table. An empty word is all zeros, so every entry starts
  // at row 0 with the spillover count.
  localparam int unsigned FRT_ENTRIES = 16;
  localparam int unsigned FRT_INDEX_W = $clog2(FRT_ENTRIES);
  localparam int unsigned FRT_COUNT_W = 20;
  localparam logic [FRT_COUNT_W-1:0] FRT_COUNT_MAX = '1;

  typedef struct packed {
    logic [ROW_W-1:0]       row;
    logic [FRT_COUNT_W-1:0] count;
  } frt_entry_t;

  typedef struct packed {
    logic [FRT_COUNT_W-1:0]       spill;
    frt_entry_t [FRT_ENTRIES-1:0] entry;
  } frt_word_t;

  localparam int unsigned FRT_WORD_W = $bits(frt_word_t);

  // Table windows, in refreshes of a bank: log2 of the row period per mode
  localparam int unsigned WINDOW_W = 14;
  localparam logic [3:0] WINDOW_LOG2_NORMAL = 4'd13;
  localparam logic [3:0] WINDOW_LOG2_SAME_BANK = 4'd14;

  // RAA counters, as wide as RAAMMT
  localparam int unsigned RAA_W = 10;

  /* verilator lint_on UNUSEDPARAM */

endpackage
