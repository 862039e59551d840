// =============================================================================
// spb_gf_mul.sv : GF(64) and GF(256) multiplier
// =============================================================================

module spb_gf_mul
  import spb_pkg::*;
(
  input  logic              gf256,
  input  logic [POLY_W-1:0] poly,
  input  logic [ SYM_W-1:0] a,
  input  logic [ SYM_W-1:0] b,
  output logic [ SYM_W-1:0] product
);

  assign product = spb_gf_multiply(a, b, gf256, poly[SYM_W-1:0]);

endmodule
