// =============================================================================
// spb_gf_perm.sv : message symbols times an edge coefficient
// =============================================================================

module spb_gf_perm
  import spb_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input logic clk,
  input logic rst_n,

  input  logic                    in_valid,
  output logic                    in_ready,
  input  spb_msg_t                in_msg,
  input  logic     [   SYM_W-1:0] in_coef,
  input  logic                    in_gf256,
  input  logic     [  POLY_W-1:0] in_poly,
  input  logic     [TAG_BITS-1:0] in_tag,

  output logic                    out_valid,
  input  logic                    out_ready,
  output spb_msg_t                out_msg,
  output logic     [TAG_BITS-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Stage 1: request
  // ---------------------------------------------------------------------------
  logic                req_valid_q1;
  spb_msg_t            req_msg_q1;
  logic [SYM_W-1:0]    req_coef_q1;
  logic                req_gf256_q1;
  logic [SYM_W-1:0]    req_poly_q1;
  logic [TAG_BITS-1:0] req_tag_q1;
  logic                req_advance;

  assign req_advance = !out_valid || out_ready;
  assign in_ready    = !req_valid_q1 || req_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q1 <= 1'b0;
    end else if (in_ready) begin
      req_valid_q1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      req_msg_q1   <= in_msg;
      req_coef_q1  <= in_coef;
      req_gf256_q1 <= in_gf256;
      req_poly_q1  <= in_poly[SYM_W-1:0];
      req_tag_q1   <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient times the powers of x
  // ---------------------------------------------------------------------------
  // Computed once per message, so that every entry product below is a plain
  // AND-XOR of these eight symbols.
  logic [SYM_W-1:0] coef_power[SYM_W];

  always_comb begin
    coef_power[0] = req_gf256_q1 ? req_coef_q1 : SYM_W'(req_coef_q1[GF64_DEGREE-1:0]);
    for (int k = 1; k < SYM_W; k++) begin
      coef_power[k] = spb_gf_times_x(coef_power[k-1], req_gf256_q1, req_poly_q1);
    end
  end

  // ---------------------------------------------------------------------------
  // Entry products
  // ---------------------------------------------------------------------------
  spb_msg_t product_msg;

  always_comb begin
    product_msg.comp = req_msg_q1.comp;
    for (int e = 0; e < NM_MAX; e++) begin
      logic [SYM_W-1:0] sym;
      sym = req_gf256_q1 ? req_msg_q1.entry[e].sym : SYM_W'(req_msg_q1.entry[e].sym[GF64_DEGREE-1:0]);
      product_msg.entry[e].cost = req_msg_q1.entry[e].cost;
      product_msg.entry[e].sym  = '0;
      for (int b = 0; b < SYM_W; b++) begin
        product_msg.entry[e].sym ^= sym[b] ? coef_power[b] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (req_advance) begin
      out_valid <= req_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_q1 && req_advance) begin
      out_msg <= product_msg;
      out_tag <= req_tag_q1;
    end
  end

endmodule
