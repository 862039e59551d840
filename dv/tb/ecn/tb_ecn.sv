// =============================================================================
// tb_ecn.sv : check engine wrapper for the C++ testbench
// =============================================================================

module tb_ecn
  import spb_pkg::*;
#(
  parameter int TAG_BITS = 16
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic                in_valid,
  output logic                in_ready,
  input  spb_msg_t            in_a,
  input  spb_msg_t            in_b,
  input  spb_engine_cfg_t     in_cfg,
  input  logic [TAG_BITS-1:0] in_tag,

  output logic                out_valid,
  input  logic                out_ready,
  output spb_msg_t            out_msg,
  output logic [TAG_BITS-1:0] out_tag
);

  spb_ecn #(
    .TAG_BITS (TAG_BITS)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_a      (in_a),
    .in_b      (in_b),
    .in_cfg    (in_cfg),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_msg   (out_msg),
    .out_tag   (out_tag)
  );

endmodule
