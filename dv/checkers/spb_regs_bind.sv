// =============================================================================
// spb_regs_bind.sv : checker binding of the APB4 subordinate
// =============================================================================

bind spb_regs spb_regs_checker u_regs_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .apb_psel     (apb_psel),
  .apb_penable  (apb_penable),
  .apb_pwrite   (apb_pwrite),
  .apb_paddr    (apb_paddr),
  .apb_pwdata   (apb_pwdata),
  .apb_pready   (apb_pready),
  .apb_prdata   (apb_prdata),
  .apb_pslverr  (apb_pslverr),
  .irq_status_q (irq_status_q),
  .irq_enable_q (irq_enable_q),
  .irq          (irq),
  .prof_rbus_req(prof_rbus_req),
  .prof_rbus_rsp(prof_rbus_rsp),
  .ring_rbus_req(ring_rbus_req),
  .ring_rbus_rsp(ring_rbus_rsp)
);
