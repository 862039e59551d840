// =============================================================================
// spb_cn_array.sv : check node array of eight lanes
// =============================================================================

module spb_cn_array
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic            [NUM_LANES-1:0] in_valid,
  output logic            [NUM_LANES-1:0] in_ready,
  input  spb_msg_t        [NUM_LANES-1:0] in_msg,
  input  spb_engine_cfg_t [NUM_LANES-1:0] in_cfg,
  input  spb_edge_tag_t   [NUM_LANES-1:0] in_tag,

  output logic          [NUM_LANES-1:0] out_valid,
  input  logic          [NUM_LANES-1:0] out_ready,
  output spb_msg_t      [NUM_LANES-1:0] out_msg,
  output spb_edge_tag_t [NUM_LANES-1:0] out_tag
);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    spb_fb_unit u_fb_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[lane]),
      .in_ready (in_ready[lane]),
      .in_msg   (in_msg[lane]),
      .in_cfg   (in_cfg[lane]),
      .in_tag   (in_tag[lane]),
      .out_valid(out_valid[lane]),
      .out_ready(out_ready[lane]),
      .out_msg  (out_msg[lane]),
      .out_tag  (out_tag[lane])
    );
  end

endmodule
