// =============================================================================
// spb_rate_rec_bind.sv : checker binding of rate recovery
// =============================================================================

bind spb_rate_rec spb_rate_rec_checker u_rate_rec_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .job_valid        (job_valid),
  .job_ready        (job_ready),
  .job_n            (job_n),
  .job_m            (job_m),
  .job_k            (job_k),
  .job_punct        (job_punct),
  .job_llrs         (job_llrs),
  .job_new_data     (job_new_data),
  .job_erase        (job_erase),
  .tx_valid         (tx_valid),
  .tx_ready         (tx_ready),
  .tx_data          (tx_data),
  .tx_last          (tx_last),
  .old_valid        (old_valid),
  .old_ready        (old_ready),
  .old_data         (old_data),
  .llr_valid        (llr_valid),
  .llr_ready        (llr_ready),
  .llr_data         (llr_data),
  .llr_last         (llr_last),
  .wb_valid         (wb_valid),
  .wb_ready         (wb_ready),
  .wb_data          (wb_data),
  .wb_last          (wb_last),
  .done_valid       (done_valid),
  .done_ready       (done_ready),
  .done_length_error(done_length_error)
);
