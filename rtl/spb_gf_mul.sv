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

  localparam int M_SMALL = 6;
  localparam int M_LARGE = 8;
  localparam int POWERS = 2 * SYM_W - 1;

  // ---------------------------------------------------------------------------
  // Powers of x modulo the polynomial
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] power_small [POWERS];
  logic [SYM_W-1:0] power_large [POWERS];
  logic [SYM_W-1:0] power       [POWERS];

  always_comb begin
    for (int k = 0; k < POWERS; k++) begin
      power_small[k] = '0;
      power_large[k] = '0;
    end

    for (int k = 0; k < M_SMALL; k++) begin
      power_small[k][k] = 1'b1;
    end
    power_small[M_SMALL] = {2'b00, poly[M_SMALL-1:0]};
    for (int k = M_SMALL + 1; k < POWERS; k++) begin
      power_small[k] = {2'b00, power_small[k-1][M_SMALL-2:0], 1'b0}
                     ^ (power_small[k-1][M_SMALL-1] ? {2'b00, poly[M_SMALL-1:0]} : '0);
    end

    for (int k = 0; k < M_LARGE; k++) begin
      power_large[k][k] = 1'b1;
    end
    power_large[M_LARGE] = poly[M_LARGE-1:0];
    for (int k = M_LARGE + 1; k < POWERS; k++) begin
      power_large[k] = {power_large[k-1][M_LARGE-2:0], 1'b0} ^ (power_large[k-1][M_LARGE-1] ? poly[M_LARGE-1:0] : '0);
    end

    for (int k = 0; k < POWERS; k++) begin
      power[k] = gf256 ? power_large[k] : power_small[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Carry-less product
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0]  a_field;
  logic [SYM_W-1:0]  b_field;
  logic [POWERS-1:0] wide;

  assign a_field = gf256 ? a : {2'b00, a[M_SMALL-1:0]};
  assign b_field = gf256 ? b : {2'b00, b[M_SMALL-1:0]};

  always_comb begin
    wide = '0;
    for (int i = 0; i < SYM_W; i++) begin
      for (int j = 0; j < SYM_W; j++) begin
        wide[i+j] ^= a_field[i] & b_field[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reduction
  // ---------------------------------------------------------------------------
  // Product bits below x^m pass as they are and each higher bit k adds x^k mod
  // p(x), so the polynomial enters only through this XOR tree.
  always_comb begin
    product = '0;
    for (int k = 0; k < POWERS; k++) begin
      product ^= wide[k] ? power[k] : '0;
    end
  end

endmodule
