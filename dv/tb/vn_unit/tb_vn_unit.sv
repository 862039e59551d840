// =============================================================================
// tb_vn_unit.sv : VN unit testbench top
// =============================================================================

module tb_vn_unit
  import spb_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,

  input  logic                               in_valid,
  output logic                               in_ready,
  input  logic [MSG_W-1:0]                   in_channel,
  input  logic [MSG_W-1:0]                   in_sibling0,
  input  logic [MSG_W-1:0]                   in_sibling1,
  input  logic [MSG_W-1:0]                   in_sibling2,
  input  logic [1:0]                         in_count,
  input  logic [$bits(spb_engine_cfg_t)-1:0] in_cfg,
  input  logic [EDGE_TAG_W-1:0]              in_tag,

  output logic                               out_valid,
  input  logic                               out_ready,
  output logic [MSG_W-1:0]                   out_msg,
  output logic [EDGE_TAG_W-1:0]              out_tag
);

  spb_msg_t [COL_DEG_MAX-2:0] sibling;
  spb_msg_t                   out_msg_struct;
  spb_edge_tag_t              out_tag_struct;

  assign sibling[0] = spb_msg_t'(in_sibling0);
  assign sibling[1] = spb_msg_t'(in_sibling1);
  assign sibling[2] = spb_msg_t'(in_sibling2);

  spb_vn_unit u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_channel (spb_msg_t'(in_channel)),
    .in_sibling (sibling),
    .in_count   (in_count),
    .in_cfg     (spb_engine_cfg_t'(in_cfg)),
    .in_tag     (spb_edge_tag_t'(in_tag)),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_msg    (out_msg_struct),
    .out_tag    (out_tag_struct)
  );

  assign out_msg = out_msg_struct;
  assign out_tag = out_tag_struct;

endmodule
