// =============================================================================
// spb_offload_io_bind.sv : checker binding of the Offload I/O block
// =============================================================================

bind spb_offload_io spb_offload_io_checker u_offload_io_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .core_job_valid(core_job_valid),
  .core_job_ready(core_job_ready),
  .core_job      (core_job),
  .core_llr_valid(core_llr_valid),
  .core_llr_ready(core_llr_ready),
  .core_llr_data (core_llr_data),
  .core_llr_last (core_llr_last),
  .core_llr_abort(core_llr_abort),
  .core_llr_cause(core_llr_cause),
  .accepted_inc  (accepted_inc),
  .completed_inc (completed_inc),
  .res_taken     (core_res_valid && core_res_ready),
  .res_seq       (core_res_job.seq),
  .job_push      (job_push),
  .job_seq       (fe_job.seq),
  .abort_hit     (abort_hit),
  .abort_seq     (abort_seq),
  .cpl_valid     (cpl_valid),
  .cpl           (cpl)
);
