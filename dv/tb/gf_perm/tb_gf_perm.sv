// =============================================================================
// tb_gf_perm.sv : GF permutation testbench top
// =============================================================================

module tb_gf_perm
  import spb_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  in_valid,
  output logic                  in_ready,
  input  logic [MSG_W-1:0]      in_msg,
  input  logic [SYM_W-1:0]      in_coef,
  input  logic                  in_gf256,
  input  logic [POLY_W-1:0]     in_poly,
  input  logic [EDGE_TAG_W-1:0] in_tag,

  output logic                  out_valid,
  input  logic                  out_ready,
  output logic [MSG_W-1:0]      out_msg,
  output logic [EDGE_TAG_W-1:0] out_tag
);

  spb_msg_t out_msg_struct;

  spb_gf_perm #(
    .TAG_BITS (EDGE_TAG_W)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_msg    (spb_msg_t'(in_msg)),
    .in_coef   (in_coef),
    .in_gf256  (in_gf256),
    .in_poly   (in_poly),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_msg   (out_msg_struct),
    .out_tag   (out_tag)
  );

  assign out_msg = out_msg_struct;

endmodule
