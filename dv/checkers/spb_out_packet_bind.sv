// =============================================================================
// spb_out_packet_bind.sv : output packet checker binding
// =============================================================================

bind spb_out_packet spb_out_packet_checker u_out_packet_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .res_fire       (res_fire),
  .header         (header),
  .has_data       (has_data),
  .out_valid      (out_valid),
  .out_fire       (out_fire),
  .bits_wanted    (free && data_q),
  .axis_out_tdata (axis_out_tdata),
  .axis_out_tlast (axis_out_tlast),
  .axis_out_tvalid(axis_out_tvalid),
  .axis_out_tready(axis_out_tready),
  .packet_done    (packet_done)
);
