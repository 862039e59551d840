// =============================================================================
// spb_syndrome_bind.sv : checker binding of the row check
// =============================================================================

bind spb_syndrome spb_syndrome_checker u_syndrome_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .in_valid     (in_valid),
  .in_ready     (in_ready),
  .in_decision  (in_decision),
  .in_coef      (in_coef),
  .in_gf256     (in_gf256),
  .in_poly      (in_poly),
  .in_tag       (in_tag),
  .out_valid    (out_valid),
  .out_ready    (out_ready),
  .out_satisfied(out_satisfied),
  .out_frame    (out_frame),
  .out_layer    (out_layer),
  .out_iter     (out_iter),
  .out_lane     (out_lane)
);
