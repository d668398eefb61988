// Checks for the register file
module oxl_regs_chk
  import oxl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  irq,
    input logic [     IRQ_W-1:0] int_status,
    input logic [     IRQ_W-1:0] int_enable,
    input logic                  commit_req,
    input logic                  quiet,
    input logic [           7:0] raaimt,
    input logic [          19:0] post_level
);

  // APB response
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_pready_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> pready);

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> (prdata == '0));

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  // Commit handshake
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_req && !quiet) |=> commit_req);

  a_commit_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_req && quiet) |=> !commit_req);

  // Settings that writes may never reach
  a_raaimt_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) raaimt != '0);

  a_post_level_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) post_level != '0);

endmodule

bind oxl_regs oxl_regs_chk u_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pready    (pready),
    .pslverr   (pslverr),
    .prdata    (prdata),
    .irq       (irq),
    .int_status(int_status_q),
    .int_enable(int_enable_q),
    .commit_req(commit_req_q),
    .quiet     (regs.quiet),
    .raaimt    (cfg_q.raaimt),
    .post_level(cfg_q.post_level)
);
