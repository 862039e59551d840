// =============================================================================
// spb_regs_checker.sv : assertions of the APB4 subordinate
// =============================================================================

module spb_regs_checker
  import spb_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       apb_psel,
  input logic                       apb_penable,
  input logic                       apb_pwrite,
  input logic          [APB_AW-1:0] apb_paddr,
  input logic          [      31:0] apb_pwdata,
  input logic                       apb_pready,
  input logic          [      31:0] apb_prdata,
  input logic                       apb_pslverr,
  input logic          [ IRQ_W-1:0] irq_status_q,
  input logic          [ IRQ_W-1:0] irq_enable_q,
  input logic                       irq,
  input spb_rbus_req_t              prof_rbus_req,
  input spb_rbus_rsp_t              prof_rbus_rsp,
  input spb_rbus_req_t              ring_rbus_req,
  input spb_rbus_rsp_t              ring_rbus_rsp
);

  // Reset is checked from the second edge on. A simulation that starts in
  // reset applies it to a flop only at its first edge when the reset never
  // had a falling edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) begin
    after_first_edge <= 1'b1;
  end

  // Simulation properties; the formal flow reads only the one-expression
  // properties at the end, as FORMAL is defined there.
`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Manager side
  // ---------------------------------------------------------------------------
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by its access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready
    |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("APB access changed before PREADY");

  a_setup_held :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("APB address or data changed between setup and access");

  // ---------------------------------------------------------------------------
  // Subordinate side
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  a_read_zero_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_prdata == '0)
  else $error("refused access returned data");

  // Checked without the reset disable: nothing may complete in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !apb_pready && !irq)
  else $error("PREADY or irq high in reset");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq differs from IRQ_STATUS & IRQ_ENABLE");

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) !(prof_rbus_req.valid && ring_rbus_req.valid))
  else $error("request forwarded to two targets");

  a_prof_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    prof_rbus_req.valid && !prof_rbus_rsp.ready |=> prof_rbus_req.valid && $stable(
      prof_rbus_req
  ))
  else $error("profile request changed before its response");

  a_ring_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_rbus_req.valid && !ring_rbus_rsp.ready |=> ring_rbus_req.valid && $stable(
      ring_rbus_req
  ))
  else $error("ring request changed before its response");

`endif

  // ---------------------------------------------------------------------------
  // Properties for formal proof, one expression each
  // ---------------------------------------------------------------------------
  fv_ready_in_access :
  assert property (@(posedge clk) !rst_n || !apb_pready || (apb_psel && apb_penable));

  fv_ready_low_in_reset :
  assert property (@(posedge clk) !after_first_edge || rst_n || !apb_pready);

  fv_one_target :
  assert property (@(posedge clk) !(prof_rbus_req.valid && ring_rbus_req.valid));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_irq_completion :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_COMPLETION]));

  c_irq_shadow_free :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_SHADOW_FREE]));

  c_irq_validate_done :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_VALIDATE_DONE]));

  c_irq_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_DESC_ERROR]));

  c_irq_cpl_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_CPL_ERROR]));

  c_irq_burst_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_BURST_ERROR]));

  c_irq_data_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status_q[IRQ_DATA_ERROR]));

  c_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pready && apb_pslverr);

  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && !apb_pready);

endmodule
