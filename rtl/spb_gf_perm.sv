// =============================================================================
// spb_gf_perm.sv : message symbols times an edge coefficient
// =============================================================================

module spb_gf_perm
  import spb_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic                in_valid,
  output logic                in_ready,
  input  spb_msg_t            in_msg,
  input  logic [SYM_W-1:0]    in_coef,
  input  logic                in_gf256,
  input  logic [POLY_W-1:0]   in_poly,
  input  logic [TAG_BITS-1:0] in_tag,

  output logic                out_valid,
  input  logic                out_ready,
  output spb_msg_t            out_msg,
  output logic [TAG_BITS-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Stage 1: request
  // ---------------------------------------------------------------------------
  logic                req_valid_q1;
  spb_msg_t            req_msg_q1;
  logic [SYM_W-1:0]    req_coef_q1;
  logic                req_gf256_q1;
  logic [POLY_W-1:0]   req_poly_q1;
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
      req_poly_q1  <= in_poly;
      req_tag_q1   <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry multipliers
  // ---------------------------------------------------------------------------
  spb_msg_t product_msg;

  assign product_msg.comp = req_msg_q1.comp;

  for (genvar k = 0; k < NM_MAX; k++) begin : g_entry
    assign product_msg.entry[k].cost = req_msg_q1.entry[k].cost;

    spb_gf_mul u_mul (
      .gf256   (req_gf256_q1),
      .poly    (req_poly_q1),
      .a       (req_msg_q1.entry[k].sym),
      .b       (req_coef_q1),
      .product (product_msg.entry[k].sym)
    );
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
