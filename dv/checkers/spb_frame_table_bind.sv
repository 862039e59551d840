// =============================================================================
// spb_frame_table_bind.sv : checker binding of the frame table
// =============================================================================

bind spb_frame_table spb_frame_table_checker u_frame_table_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .job_fire       (job_fire),
  .job_frame      (job_frame),
  .free_frame     (free_frame),
  .state_q        (state_q),
  .mapped_q       (mapped_q),
  .aborted_q      (aborted_q),
  .page_free_valid(page_free_valid),
  .page_free_frame(page_free_frame),
  .c2v_busy       (c2v_busy),
  .c2v_frame      (c2v_frame),
  .map_valid      (map_valid),
  .map_frame      (map_frame),
  .map_page       (map_page),
  .ready_valid    (ready_valid),
  .slot_busy      (slot_busy),
  .slot_mapped    (slot_mapped),
  .slot_abort     (slot_abort),
  .slot_frame     (slot_frame),
  .slot_done      (slot_done),
  .slot_done_old  (slot_done_old),
  .slot_old_frame (slot_old_frame)
);
