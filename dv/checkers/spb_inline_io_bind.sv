// =============================================================================
// spb_inline_io_bind.sv : checker binding of the Inline I/O block
// =============================================================================

bind spb_inline_io spb_inline_io_checker u_inline_io_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .axis_in_tready (axis_in_tready),
  .axis_out_tdata (axis_out_tdata),
  .axis_out_tlast (axis_out_tlast),
  .axis_out_tvalid(axis_out_tvalid),
  .axis_out_tready(axis_out_tready),
  .core_job_valid (core_job_valid),
  .core_job_ready (core_job_ready),
  .core_job       (core_job),
  .core_llr_valid (core_llr_valid),
  .core_llr_ready (core_llr_ready),
  .core_llr_data  (core_llr_data),
  .core_llr_last  (core_llr_last),
  .core_llr_abort (core_llr_abort),
  .core_llr_cause (core_llr_cause),
  .accepted_inc   (accepted_inc),
  .completed_inc  (completed_inc)
);
