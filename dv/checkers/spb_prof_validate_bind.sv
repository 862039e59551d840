// =============================================================================
// spb_prof_validate_bind.sv : validation checker binding
// =============================================================================

bind spb_prof_validate spb_prof_validate_checker u_prof_validate_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .start   (start),
  .done    (done),
  .ram_req (ram_req),
  .ram_addr(ram_addr),
  .busy    (state_q != V_IDLE)
);
