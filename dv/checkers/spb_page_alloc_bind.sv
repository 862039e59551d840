// =============================================================================
// spb_page_alloc_bind.sv : checker binding of the page allocator
// =============================================================================

bind spb_page_alloc spb_page_alloc_checker u_page_alloc_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .req_valid     (req_valid),
  .req_frame     (req_frame),
  .req_first     (req_first),
  .req_pages     (req_pages),
  .grant_valid   (grant_valid),
  .grant_take    (grant_take),
  .c2v_busy      (c2v_busy),
  .c2v_frame     (c2v_frame),
  .c2v_drop      (c2v_drop),
  .c2v_done_valid(c2v_done_valid),
  .c2v_done_frame(c2v_done_frame),
  .free_valid    (free_valid),
  .free_frame    (free_frame),
  .map_valid     (map_valid),
  .map_frame     (map_frame),
  .map_index     (map_index),
  .map_page      (map_page),
  .free_map_q    (free_map_q),
  .release_mask  (release_mask)
);
