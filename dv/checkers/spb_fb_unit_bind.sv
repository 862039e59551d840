// =============================================================================
// spb_fb_unit_bind.sv : checker binding of the forward-backward unit
// =============================================================================

bind spb_fb_unit spb_fb_unit_checker u_fb_unit_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .in_valid       (in_valid),
  .in_ready       (in_ready),
  .in_msg         (in_msg),
  .in_cfg         (in_cfg),
  .in_tag         (in_tag),
  .out_valid      (out_valid),
  .out_ready      (out_ready),
  .out_msg        (out_msg),
  .out_tag        (out_tag),
  .in_take        (in_take),
  .in_index       (in_index),
  .row_active_q   (row_active_q),
  .row_open_q     (row_open_q),
  .row_done_q     (row_done_q),
  .row_head_q     (row_head_q),
  .sel_valid_q    (sel_valid_q),
  .sel_row_q      (sel_row_q),
  .sel_a_q        (sel_a_q),
  .sel_b_q        (sel_b_q),
  .op_valid_q     (op_valid_q),
  .op_engine_q    (op_engine_q),
  .engine_in_ready(engine_in_ready),
  .wb_take        (result_take),
  .wb_key         (result_key),
  .retire         (retire)
);

bind spb_fb_rows spb_fb_rows_checker u_fb_rows_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_take    (in_take),
  .in_cfg     (in_cfg),
  .in_new_row (in_new_row),
  .open_row_q (open_row_q),
  .row_cfg_q  (row_cfg_q),
  .row_count_q(row_count_q)
);

bind spb_fb_store spb_fb_store_checker u_fb_store_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_write      (in_write),
  .wb_write      (wb_write),
  .wb_bank       (wb_bank),
  .out_read      (out_read),
  .out_from_input(out_from_input),
  .out_port_busy (out_port_busy),
  .ua_read       (ua_read),
  .ub_read       (ub_read),
  .f_read        (f_read),
  .b_read        (b_read),
  .ua_read_addr  (ua_read_addr),
  .ub_read_addr  (ub_read_addr),
  .f_read_addr   (f_read_addr),
  .b_read_addr   (b_read_addr),
  .v_read_addr   (v_read_addr),
  .in_addr       (in_addr),
  .wb_addr       (wb_addr)
);

bind spb_fb_out spb_fb_out_checker u_fb_out_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_take       (in_take),
  .out_read      (out_read),
  .out_valid     (out_valid),
  .out_ready     (out_ready),
  .read_pending_q(read_pending_q),
  .queue_count_q (queue_count_q),
  .head_valid_q  (head_valid_q),
  .next_valid_q  (next_valid_q),
  .shift         (shift),
  .tag_count_q   (tag_count_q)
);
