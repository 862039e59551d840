// =============================================================================
// spb_gf_perm_bind.sv : checker binding of the GF permutation
// =============================================================================

bind spb_gf_perm spb_gf_perm_checker #(
  .TAG_BITS(TAG_BITS)
) u_gf_perm_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_msg   (in_msg),
  .in_coef  (in_coef),
  .in_gf256 (in_gf256),
  .in_poly  (in_poly),
  .in_tag   (in_tag),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_msg  (out_msg),
  .out_tag  (out_tag)
);
