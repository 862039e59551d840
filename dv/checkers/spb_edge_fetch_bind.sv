// =============================================================================
// spb_edge_fetch_bind.sv : checker binding of the edge fetch
// =============================================================================

bind spb_edge_fetch spb_edge_fetch_checker u_edge_fetch_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .start       (start),
  .flush       (flush),
  .idle        (idle),
  .et_req_valid(et_req_valid),
  .et_req_ready(et_req_ready),
  .et_rsp_valid(et_rsp_valid),
  .pend_valid  (pend_valid),
  .rsp_word    (rsp_live && pend_head.kind == KIND_WORD),
  .rsp_link1   (rsp_live && pend_head.kind == KIND_LINK1),
  .rsp_link2   (rsp_live && pend_head.kind == KIND_LINK2),
  .rsp_mask    (rsp_live && pend_head.kind == KIND_MASK),
  .word_ready  (word_ready),
  .link1_ready (link1_ready),
  .link2_ready (link2_ready),
  .mask_ready  (mask_ready),
  .out_valid   (out_valid),
  .out_ready   (out_ready),
  .out_edge    (out_edge)
);
