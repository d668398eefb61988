// Write-queue slot state between host and scheduler
interface oxl_wq_if;
  import oxl_pkg::*;

  // host to scheduler
  logic [WQ_DEPTH-1:0] eligible;
  logic [WQ_DEPTH-1:0] cancel;

  // scheduler to host
  logic [WQ_DEPTH-1:0] locked;
  logic                drop_valid;
  logic [WQ_IDX_W-1:0] drop_slot;
  // slots whose WR is among the column finalists
  logic [WQ_DEPTH-1:0] wr_fin;

  modport host(output eligible, output cancel, input locked, input drop_valid, input drop_slot,
               input wr_fin);
  modport sched(input eligible, input cancel, output locked, output drop_valid, output drop_slot,
                output wr_fin);
endinterface
