// =============================================================================
// spb_fb_unit_bind.sv : checker binding of the forward-backward unit
// =============================================================================

bind spb_fb_unit spb_fb_unit_checker #(
  .ROWS  (spb_cn_pkg::FB_ROWS),
  .SLOTS (spb_cn_pkg::FB_SLOTS),
  .TAGS  (spb_cn_pkg::FB_TAGS)
) u_fb_unit_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_valid      (in_valid),
  .in_ready      (in_ready),
  .in_msg        (in_msg),
  .in_cfg        (in_cfg),
  .in_tag        (in_tag),
  .out_valid     (out_valid),
  .out_ready     (out_ready),
  .out_msg       (out_msg),
  .out_tag       (out_tag),
  .in_take       (in_take),
  .in_new_row    (in_new_row),
  .in_index      (in_index),
  .in_slot       (in_slot),
  .wb_take       (wb_take),
  .wb_slot       (wb_slot),
  .slot_used_q   (slot_used_q),
  .free_count_q  (free_count_q),
  .spare         (spare),
  .hit_a         (hit_a),
  .hit_b         (hit_b),
  .hit_out       (hit_out),
  .sel_valid_q   (sel_valid_q),
  .sel_accept    (sel_accept),
  .out_load      (out_load),
  .retire        (retire),
  .out_sel_row_q (out_sel_row_q),
  .row_head_q    (row_head_q),
  .open_row_q    (open_row_q),
  .row_count_q   (row_count_q),
  .row_active_q  (row_active_q),
  .row_open_q    (row_open_q),
  .row_edges_q   (row_edges_q),
  .row_cfg_q     (row_cfg_q),
  .row_held_q    (row_held_q),
  .tag_count_q   (tag_count_q)
);
