// =============================================================================
// spb_decision_bind.sv : checker binding of the decision engine
// =============================================================================

bind spb_decision spb_decision_checker #(
  .TAG_BITS(spb_pkg::EDGE_TAG_W)
) u_decision_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid   (in_valid),
  .in_ready   (in_ready),
  .in_u       (in_u),
  .in_c2v     (in_c2v),
  .in_cfg     (in_cfg),
  .in_tag     (in_tag),
  .out_valid  (out_valid),
  .out_ready  (out_ready),
  .out_sym    (out_sym),
  .out_tag    (out_tag),
  .out_count_q(out_count_q)
);
