// =============================================================================
// tb_decision.sv : decision testbench top
// =============================================================================

module tb_decision
  import spb_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,

  input  logic                               in_valid,
  output logic                               in_ready,
  input  logic [MSG_W-1:0]                   in_u,
  input  logic [MSG_W-1:0]                   in_c2v,
  input  logic [$bits(spb_engine_cfg_t)-1:0] in_cfg,
  input  logic [EDGE_TAG_W-1:0]              in_tag,

  output logic                               out_valid,
  input  logic                               out_ready,
  output logic [SYM_W-1:0]                   out_sym,
  output logic [EDGE_TAG_W-1:0]              out_tag
);

  spb_decision u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_u      (spb_msg_t'(in_u)),
    .in_c2v    (spb_msg_t'(in_c2v)),
    .in_cfg    (spb_engine_cfg_t'(in_cfg)),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_sym   (out_sym),
    .out_tag   (out_tag)
  );

endmodule
