// =============================================================================
// tb_syndrome.sv : row check testbench top
// =============================================================================

module tb_syndrome
  import spb_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  in_valid,
  output logic                  in_ready,
  input  logic [SYM_W-1:0]      in_decision,
  input  logic [SYM_W-1:0]      in_coef,
  input  logic                  in_gf256,
  input  logic [POLY_W-1:0]     in_poly,
  input  logic [EDGE_TAG_W-1:0] in_tag,

  output logic                  out_valid,
  input  logic                  out_ready,
  output logic                  out_satisfied,
  output logic [FRAME_W-1:0]    out_frame,
  output logic [LAYER_W-1:0]    out_layer,
  output logic [ITER_W-1:0]     out_iter,
  output logic [2:0]            out_lane
);

  spb_syndrome u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_decision   (in_decision),
    .in_coef       (in_coef),
    .in_gf256      (in_gf256),
    .in_poly       (in_poly),
    .in_tag        (spb_edge_tag_t'(in_tag)),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_satisfied (out_satisfied),
    .out_frame     (out_frame),
    .out_layer     (out_layer),
    .out_iter      (out_iter),
    .out_lane      (out_lane)
  );

endmodule
