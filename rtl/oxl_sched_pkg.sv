// Scheduler-internal types
package oxl_sched_pkg;
  import oxl_pkg::*;

  // Ages saturate at 4095 cycles, the largest write age limit
  localparam int unsigned AGE_W = 12;

  // Finalist priority bits, highest first; the low bits carry the age
  localparam int unsigned PRIO_URGENT = 7;
  localparam int unsigned PRIO_CLEAN = 6;
  localparam int unsigned PRIO_READY = 5;
  localparam int unsigned PRIO_PREFER = 4;
  localparam int unsigned PRIO_AGE_W = 4;

  localparam logic [PRIO_W-1:0] PRIO_MAINT_URGENT = 8'hFF;
  localparam logic [PRIO_W-1:0] PRIO_MAINT_PENDING = 8'h7F;

  // Head of one bank queue; mixed is set while the queue holds more than one
  // row, shared while it holds more than one requester
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [REQ_W-1:0] requester;
    logic             merge;
    logic [AGE_W-1:0] age;
    logic             next_hit;
    logic             mixed;
    logic             shared;
  } head_t;

  // Candidate of one bank; rank and bank follow from its position
  typedef struct packed {
    logic              valid;
    logic [PRIO_W-1:0] prio;
    cmd_e              cmd;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic              ap;
    logic [TAG_W-1:0]  tag;
  } bank_cand_t;

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (&age) ? age : age + 1'b1;
  endfunction

  // Eight-cycle buckets, and every request of at least top cycles shares the
  // top bucket. The formal harness lowers top to reach that bucket early.
  localparam int unsigned AGE_TOP = 120;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PRIO_AGE_W-1:0] age_bucket(input logic [AGE_W-1:0] age,
                                                       input int unsigned top);
    return (32'(age) >= top) ? {PRIO_AGE_W{1'b1}} : age[6:3];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_row_cmd(input cmd_e cmd);
    return cmd == CMD_ACT || cmd == CMD_PRE;
  endfunction

  function automatic logic is_cas_cmd(input cmd_e cmd);
    return cmd == CMD_RD || cmd == CMD_WR;
  endfunction

  function automatic logic is_maint_cmd(input cmd_e cmd);
    return cmd == CMD_REFAB || cmd == CMD_REFSB || cmd == CMD_RFM || cmd == CMD_DRFM;
  endfunction

endpackage
