// =============================================================================
// spb_ring_cq_order_bind.sv : completion order checker binding
// =============================================================================

bind spb_ring_cq spb_ring_cq_order_checker u_ring_cq_order_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .acc_push     (acc_push),
  .acc_ring     (acc_ring),
  .acc_tag      (acc_tag),
  .acc_seq      (acc_seq),
  .cpl_valid    (cpl_valid),
  .cpl          (cpl),
  .ready        (ready),
  .issue        (issue),
  .pick         (pick),
  .rsp_full     (!rsp_room),
  .rec_cmd_valid(rec_cmd_valid),
  .rec_cmd_ready(rec_cmd_ready),
  .rec_valid    (rec_valid),
  .rec_ready    (rec_ready),
  .rec_data     (rec_data),
  .counted      (!rsp_drop),
  .rec_done     (rec_done),
  .rec_err      (rec_err),
  .rec_written  (rec_written),
  .rec_ring     (rec_ring),
  .rec_failed   (rec_failed),
  .cq_stopped   (cq_stopped),
  .cq_mask      (cq_mask),
  .cq_head      (cq_head),
  .cq_tail      (cq_tail)
);
