// =============================================================================
// spb_burst_buf_bind.sv : checker binding of the burst buffer
// =============================================================================

bind spb_burst_buf spb_burst_buf_checker #(
  .DEPTH(DEPTH),
  .PTR_W(PTR_W)
) u_burst_buf_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .wr_valid     (wr_valid),
  .wr_ready     (wr_ready),
  .wr_close     (wr_close),
  .wr_drop      (wr_drop),
  .rd_valid     (rd_valid),
  .rd_ready     (rd_ready),
  .rd_data      (rd_data),
  .wr_ptr_q     (wr_ptr_q),
  .commit_ptr_q (commit_ptr_q),
  .rd_ptr_q     (rd_ptr_q),
  .rbuf_count_q (rbuf_count_q),
  .rd_inflight_q(rd_inflight_q),
  .rd_issue     (rd_issue)
);
