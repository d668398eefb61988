// Write-queue slot state between host and scheduler
interface oxl_wq_if;
  import oxl_pkg::*;

  // host to scheduler
  logic [WQ_DEPTH-1:0] eligible;
  logic [WQ_DEPTH-1:0] cancel;

  // scheduler to host
  logic                drop_valid;
  logic [WQ_IDX_W-1:0] drop_slot;

  modport host(output eligible, output cancel, input drop_valid, input drop_slot);
  modport sched(input eligible, input cancel, output drop_valid, output drop_slot);
endinterface
