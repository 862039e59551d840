// =============================================================================
// spb_offload_seq_bind.sv : Offload sequencer checker binding
// =============================================================================

bind spb_offload_seq spb_offload_seq_checker u_offload_seq_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .stream_start (stream_start),
  .old_cmd_valid(old_cmd_valid),
  .old_cmd_ready(old_cmd_ready),
  .old_sent     (old_sent_q)
);
