// =============================================================================
// spb_offload_stream_checker.sv : old-buffer read command of a stream
// =============================================================================

module spb_offload_stream_checker (
  input logic clk,
  input logic rst_n,

  input logic stream_start,
  input logic old_cmd_valid,
  input logic old_cmd_ready,
  input logic old_sent
);

  logic old_fire;

  assign old_fire = old_cmd_valid && old_cmd_ready;

  // The read channel of the old buffer is idle when a stream starts, because
  // the previous stream ended only after rate recovery took its whole old
  // buffer.
  a_old_ready_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) stream_start |=> !old_cmd_valid || old_cmd_ready)
  else $error("old-buffer read command not taken in the first cycle of its stream");

  a_old_sent_by_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_start && !old_sent && !old_fire |=> !old_sent)
  else $error("old-buffer read command counted as sent without its handshake");

  c_old_fire :
  cover property (@(posedge clk) disable iff (!rst_n) old_fire);

endmodule
