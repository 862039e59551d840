// =============================================================================
// spb_page_alloc_bind.sv : checker binding of the page allocator
// =============================================================================

bind spb_page_alloc spb_page_alloc_checker u_page_alloc_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .req_valid  (req_valid),
  .req_pages  (req_pages),
  .grant_valid(grant_valid),
  .grant_base (grant_base),
  .grant_take (grant_take),
  .free_valid (free_valid),
  .free_base  (free_base),
  .free_pages (free_pages)
);
