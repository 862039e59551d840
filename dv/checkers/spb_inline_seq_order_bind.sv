// =============================================================================
// spb_inline_seq_order_bind.sv : Inline issue order checker binding
// =============================================================================

bind spb_inline_seq spb_inline_seq_order_checker u_inline_seq_order_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .acc_push      (q_push),
  .acc_job       (fe_job),
  .acc_llrs      (fe_job_llrs),
  .issue         (core_job_fire),
  .issue_job     (core_job),
  .core_job_ready(core_job_ready),
  .core_llr_ready(core_llr_ready),
  .sj_ready      (sj_ready),
  .sj_busy       (sj_busy),
  .rr_job_ready  (rr_job_ready),
  .rr_tx_ready   (rr_tx_ready),
  .buf_valid     (buf_valid),
  .abort_valid   (abort_valid),
  .rr_done_valid (rr_done_valid),
  .seq_idle      (q_count_q == '0 && state_q == H_IDLE && !tx_active_q && !stream_active_q)
);
