// =============================================================================
// tb_fb_unit.sv : forward-backward unit wrapper for the C++ testbench
// =============================================================================

module tb_fb_unit
  import spb_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  input  logic            in_valid,
  output logic            in_ready,
  input  spb_msg_t        in_msg,
  input  spb_engine_cfg_t in_cfg,
  input  spb_edge_tag_t   in_tag,

  output logic            out_valid,
  input  logic            out_ready,
  output spb_msg_t        out_msg,
  output spb_edge_tag_t   out_tag
);

  spb_fb_unit u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_msg    (in_msg),
    .in_cfg    (in_cfg),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_msg   (out_msg),
    .out_tag   (out_tag)
  );

endmodule
