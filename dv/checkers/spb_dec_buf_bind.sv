// =============================================================================
// spb_dec_buf_bind.sv : checker binding of the decision buffer
// =============================================================================

bind spb_dec_buf spb_dec_buf_checker u_dec_buf_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .former_rd     (former_rd),
  .former_frame  (former_frame),
  .merge_valid_q (merge_valid_q),
  .merge_frame_q (merge_frame_q),
  .merge_bypass_q(merge_bypass_q),
  .slot_frame    (slot_frame),
  .ret_rd_req    (ret_rd_req),
  .ret_rd_addr   (ret_rd_addr),
  .ret_wr_req    (ret_wr_req),
  .ret_wr_addr   (ret_wr_addr),
  .out_req       (out_req),
  .out_frame     (out_frame)
);
