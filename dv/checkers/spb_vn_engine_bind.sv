// =============================================================================
// spb_vn_engine_bind.sv : checker binding of the VN engine
// =============================================================================

bind spb_vn_engine spb_vn_checker #(
  .TAG_BITS(TAG_BITS)
) u_vn_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_valid      (in_valid),
  .in_ready      (in_ready),
  .in_a          (in_a),
  .in_b          (in_b),
  .in_cfg        (in_cfg),
  .in_tag        (in_tag),
  .out_valid     (out_valid),
  .out_ready     (out_ready),
  .out_msg       (out_msg),
  .out_tag       (out_tag),
  .advance       (advance),
  .step_done_q   (step_done_q),
  .comp_pending_q(comp_pending_q),
  .cell_valid_q  (cell_valid_q),
  .cell_cost_q   (cell_cost_q)
);
