// =============================================================================
// spb_page_use_bind.sv : page ownership checker of the decoder core
// =============================================================================

bind spb_dec_core spb_page_use_checker #(
  .NUM_REQ(NUM_LANES + NUM_WR)
) u_page_use_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_push   (u_mem.obs_push),
  .in_addr   (u_mem.in_addr),
  .in_page   (u_mem.in_page),
  .free_map_q(u_sched.u_frames.u_pages.free_map_q),
  .owner_q   (u_sched.u_frames.u_pages.owner_q)
);
