// Issued-command broadcast, one entry per command slot
interface oxl_issue_if;
  import oxl_pkg::*;

  issue_t [SLOTS-1:0] slot;

  modport tx(output slot);
  modport rx(input slot);
endinterface
