// =============================================================================
// tb_gf_tables.sv : GF table testbench top
// =============================================================================

module tb_gf_tables
  import spb_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,

  input  logic              build_valid,
  output logic              build_ready,
  input  logic              build_gf256,
  input  logic [POLY_W-1:0] build_poly,

  input  logic              lookup_valid,
  output logic              lookup_ready,
  input  logic [SYM_W-1:0]  lookup_sym,
  output logic              lookup_rsp_valid,
  input  logic              lookup_rsp_ready,
  output logic [SYM_W-1:0]  lookup_rsp_sym,
  output logic [SYM_W-1:0]  lookup_rsp_inv,

  output logic              tables_valid,
  output logic              tables_gf256,
  output logic              tables_primitive
);

  spb_gf_tables u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .build_valid      (build_valid),
    .build_ready      (build_ready),
    .build_gf256      (build_gf256),
    .build_poly       (build_poly),
    .lookup_valid     (lookup_valid),
    .lookup_ready     (lookup_ready),
    .lookup_sym       (lookup_sym),
    .lookup_rsp_valid (lookup_rsp_valid),
    .lookup_rsp_ready (lookup_rsp_ready),
    .lookup_rsp_sym   (lookup_rsp_sym),
    .lookup_rsp_inv   (lookup_rsp_inv),
    .tables_valid     (tables_valid),
    .tables_gf256     (tables_gf256),
    .tables_primitive (tables_primitive)
  );

endmodule
