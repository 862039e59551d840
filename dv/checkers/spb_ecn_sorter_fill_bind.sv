// =============================================================================
// spb_ecn_sorter_fill_bind.sv : fill cover binding of the sorter
// =============================================================================

bind spb_ecn_sorter spb_ecn_sorter_fill_checker u_ecn_sorter_fill_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .load_valid  (load_valid),
  .load_ready  (load_ready),
  .load_nm     (load_nm),
  .result_valid(result_valid),
  .result_ready(result_ready),
  .result_msg  (result_msg)
);
