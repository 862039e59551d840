// =============================================================================
// spb_ecn_bind.sv : checker binding of the check engine
// =============================================================================

bind spb_ecn spb_ecn_checker #(
  .TAG_BITS(TAG_BITS)
) u_ecn_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_valid      (in_valid),
  .in_ready      (in_ready),
  .in_ready_ahead(in_ready_ahead),
  .in_a          (in_a),
  .in_b          (in_b),
  .in_cfg        (in_cfg),
  .in_tag        (in_tag),
  .out_valid     (out_valid),
  .out_ready     (out_ready),
  .out_msg       (out_msg),
  .out_tag       (out_tag)
);

bind spb_ecn_sorter spb_ecn_sorter_checker #(
  .TAG_BITS(TAG_BITS)
) u_sorter_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .load_valid    (load_valid),
  .load_ready    (load_ready),
  .result_valid  (result_valid),
  .result_ready  (result_ready),
  .result_msg    (result_msg),
  .result_tag    (result_tag),
  .busy_q        (busy_q),
  .cell_q        (cell_q),
  .b_cost_q      (b_cost_q),
  .nm_q          (nm_q),
  .flight_q      (flight_q),
  .collect_done_q(collect_done_q),
  .dup_valid_q2  (dup_valid_q2),
  .dup_first_q2  (dup_first_q2),
  .move          (move)
);
