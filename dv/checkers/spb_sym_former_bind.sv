// =============================================================================
// spb_sym_former_bind.sv : checker bindings of the symbol former
// =============================================================================

bind spb_sym_former spb_sym_former_checker u_sym_former_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .frame_valid  (frame_valid),
  .frame_ready  (frame_ready),
  .frame_id     (frame_id),
  .frame_gf256  (frame_gf256),
  .frame_poly   (frame_poly),
  .frame_nm     (frame_nm),
  .frame_offset (frame_offset),
  .frame_n      (frame_n),
  .llr_valid    (llr_valid),
  .llr_ready    (llr_ready),
  .llr_data     (llr_data),
  .llr_last     (llr_last),
  .llr_abort    (llr_abort),
  .inv_valid    (inv_valid),
  .inv_ready    (inv_ready),
  .inv_frame    (inv_frame),
  .inv_sym      (inv_sym),
  .inv_value    (inv_value),
  .inv_last     (inv_last),
  .msg_valid    (msg_valid),
  .msg_ready    (msg_ready),
  .msg_frame    (msg_frame),
  .msg_col      (msg_col),
  .msg_data     (msg_data),
  .msg_best     (msg_best),
  .done_valid   (done_valid),
  .done_ready   (done_ready),
  .done_frame   (done_frame),
  .done_abort   (done_abort),
  .done_bad_poly(done_bad_poly)
);

bind spb_former_lane spb_former_lane_checker u_former_lane_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .load_valid(load_valid),
  .load_ready(load_ready),
  .msg_valid (msg_valid),
  .msg_grant (msg_grant),
  .busy_q    (busy_q),
  .pop_last  (pop_last),
  .gf256     (meta_q.gf256),
  .cell_q    (cell_q)
);
