// =============================================================================
// spb_ecn_sorter_out_bind.sv : sorter result checker binding
// =============================================================================

bind spb_ecn_sorter spb_ecn_sorter_out_checker u_ecn_sorter_out_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .load_valid  (load_valid),
  .load_ready  (load_ready),
  .load_nm     (load_nm),
  .result_valid(result_valid),
  .result_ready(result_ready),
  .result_msg  (result_msg),
  .busy_q      (busy_q),
  .cell_q      (cell_q),
  .b_cost_q    (b_cost_q),
  .nm_q        (nm_q)
);
