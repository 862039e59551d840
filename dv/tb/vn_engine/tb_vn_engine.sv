// =============================================================================
// tb_vn_engine.sv : VN engine testbench top
// =============================================================================

module tb_vn_engine
  import spb_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  input  logic                          in_valid,
  output logic                          in_ready,
  input  logic [MSG_W-1:0]              in_a,
  input  logic [MSG_W-1:0]              in_b,
  input  logic [$bits(spb_engine_cfg_t)-1:0] in_cfg,
  input  logic [EDGE_TAG_W-1:0]         in_tag,

  output logic                          out_valid,
  input  logic                          out_ready,
  output logic [MSG_W-1:0]              out_msg,
  output logic [EDGE_TAG_W-1:0]         out_tag
);

  spb_msg_t out_msg_struct;

  spb_vn_engine #(
    .TAG_BITS (EDGE_TAG_W)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_a      (spb_msg_t'(in_a)),
    .in_b      (spb_msg_t'(in_b)),
    .in_cfg    (spb_engine_cfg_t'(in_cfg)),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_msg   (out_msg_struct),
    .out_tag   (out_tag)
  );

  assign out_msg = out_msg_struct;

endmodule
