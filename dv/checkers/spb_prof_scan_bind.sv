// =============================================================================
// spb_prof_scan_bind.sv : validation scan checker binding
// =============================================================================

bind spb_prof_scan spb_prof_scan_checker #(
  .COL_AW (COL_AW),
  .PIVOT_W(PIVOT_W)
) u_prof_scan_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .edge_valid   (edge_valid),
  .sweep_active (sweep_active_q),
  .fill_active  (fill_active_q),
  .rec_rd_req   (rec_rd_req),
  .rec_rd_addr  (rec_rd_addr),
  .rec_wr_req   (rec_wr_req),
  .rec_wr_addr  (rec_wr_addr),
  .pivot_rd_req (pivot_rd_req),
  .pivot_rd_addr(pivot_rd_addr),
  .pivot_wr_req (pivot_wr_req),
  .pivot_wr_addr(pivot_wr_addr),
  .forward_near (c_fire && near_valid_q && near_col_q == c_col),
  .forward_far  (c_fire && far_valid_q && far_col_q == c_col && !(near_valid_q && near_col_q == c_col))
);
