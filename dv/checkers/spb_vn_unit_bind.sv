// =============================================================================
// spb_vn_unit_bind.sv : checker binding of the VN unit
// =============================================================================

bind spb_vn_unit spb_vn_unit_checker u_vn_unit_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .in_valid        (in_valid),
  .in_ready        (in_ready),
  .in_channel      (in_channel),
  .in_sibling      (in_sibling),
  .in_count        (in_count),
  .in_cfg          (in_cfg),
  .in_tag          (in_tag),
  .out_valid       (out_valid),
  .out_ready       (out_ready),
  .out_msg         (out_msg),
  .out_tag         (out_tag),
  .chain_busy_q    (chain_busy),
  .engine_out_valid(engine_out_valid),
  .engine_out_final(engine_out_final),
  .order_push      (in_accept),
  .order_push_ready(order_push_ready),
  .order_pop       (order_pop),
  .order_head_valid(order_head_valid)
);
