// =============================================================================
// spb_offload_stream_bind.sv : Offload stream checker binding
// =============================================================================

bind spb_offload_stream spb_offload_stream_checker u_offload_stream_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .stream_start (stream_start),
  .old_cmd_valid(old_cmd_valid),
  .old_cmd_ready(old_cmd_ready),
  .old_sent     (old_sent_q)
);
