// Register file checker

module zm_ctl_regs_chk #(
    parameter int IRQ_W = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ap_reg_req,
    input logic             ap_write,
    input logic [      3:0] ap_strb,
    input logic             cm_commit_req,
    input logic             cm_cancel_req,
    input logic             sq_restart,
    input logic             rg_err,
    input logic             rg_wr,
    input logic [IRQ_W-1:0] rg_irq_set,
    input logic [IRQ_W-1:0] rg_irq_status_q,
    input logic [IRQ_W-1:0] rg_irq_enable_q,
    input logic             irq
);

  // mark the clocks after reset release
  logic live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // level interrupt follows enabled status
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> irq == |($past(
      rg_irq_status_q
  ) & $past(
      rg_irq_enable_q
  )));

  // an event is never lost to a clear in the same clock
  a_irq_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) |rg_irq_set |=> (rg_irq_status_q & $past(
      rg_irq_set
  )) == $past(
      rg_irq_set
  ));

  // a refused access writes nothing
  a_refused_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) ap_reg_req && rg_err |-> !rg_wr);

  // a write without strobes requests nothing
  a_no_strobe_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) ap_reg_req && ap_write && (ap_strb == 4'd0)
      |-> !cm_commit_req && !cm_cancel_req && !sq_restart);

endmodule

bind zm_ctl_regs zm_ctl_regs_chk #(
    .IRQ_W(ZM_IRQ_W)
) u_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ap_reg_req     (ap_reg_req),
    .ap_write       (ap_write),
    .ap_strb        (ap_strb),
    .cm_commit_req  (cm_commit_req),
    .cm_cancel_req  (cm_cancel_req),
    .sq_restart     (sq_restart),
    .rg_err         (rg_err),
    .rg_wr          (rg_wr),
    .rg_irq_set     (rg_irq_set),
    .rg_irq_status_q(rg_irq_status_q),
    .rg_irq_enable_q(rg_irq_enable_q),
    .irq            (irq)
);
