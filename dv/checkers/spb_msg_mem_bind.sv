// =============================================================================
// spb_msg_mem_bind.sv : checker binding of the message memory
// =============================================================================

bind spb_msg_mem spb_msg_mem_checker #(
  .NUM_RD   (NUM_RD),
  .NUM_WR   (NUM_WR),
  .SLOT_RD  (SLOT_RD),
  .SLOT_WR  (SLOT_WR),
  .RD_CREDIT(RD_CREDIT),
  .WR_USER_W(WR_USER_W)
) u_msg_mem_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .rd_req_valid(rd_req_valid),
  .rd_req_ready(rd_req_ready),
  .rd_req_addr (rd_req_addr),
  .rd_rsp_valid(rd_rsp_valid),
  .rd_rsp_ready(rd_rsp_ready),
  .rd_rsp_data (rd_rsp_data),
  .wr_req_valid(wr_req_valid),
  .wr_req_ready(wr_req_ready),
  .wr_req_addr (wr_req_addr),
  .wr_req_data (wr_req_data),
  .wr_req_user (wr_req_user),
  .wr_done     (wr_done),
  .wr_done_user(wr_done_user),
  .map_valid   (map_valid),
  .map_frame   (map_frame),
  .map_index   (map_index),
  .map_page    (map_page),
  .in_push     (obs_push),
  .in_addr     (in_addr),
  .in_page     (in_page),
  .slot_frame  (slot_frame),
  .sealed_frame(sealed_frame),
  .rsp_push    (obs_rsp_push),
  .rsp_room    (obs_rsp_room)
);
