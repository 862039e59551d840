// =============================================================================
// spb_syndrome.sv : row check of one lane
// =============================================================================

module spb_syndrome
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                       in_valid,
  output logic                       in_ready,
  input  logic          [ SYM_W-1:0] in_decision,
  input  logic          [ SYM_W-1:0] in_coef,
  input  logic                       in_gf256,
  input  logic          [POLY_W-1:0] in_poly,
  input  spb_edge_tag_t              in_tag,

  output logic                  out_valid,
  input  logic                  out_ready,
  output logic                  out_satisfied,
  output logic [   FRAME_W-1:0] out_frame,
  output logic [   LAYER_W-1:0] out_layer,
  output logic [    ITER_W-1:0] out_iter,
  output logic [LANE_IDX_W-1:0] out_lane
);

  typedef struct packed {
    logic [FRAME_W-1:0]    frame;
    logic [LAYER_W-1:0]    layer;
    logic [ITER_W-1:0]     iter;
    logic [LANE_IDX_W-1:0] lane;
  } row_id_t;

  logic advance;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;

  // ---------------------------------------------------------------------------
  // Stage 1: edge
  // ---------------------------------------------------------------------------
  logic              edge_valid_q1;
  logic              edge_last_q1;
  logic [SYM_W-1:0]  edge_decision_q1;
  logic [SYM_W-1:0]  edge_coef_q1;
  logic              edge_gf256_q1;
  logic [POLY_W-1:0] edge_poly_q1;
  row_id_t           edge_row_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_valid_q1 <= 1'b0;
      edge_last_q1  <= 1'b0;
    end else if (advance) begin
      edge_valid_q1 <= in_valid;
      edge_last_q1  <= in_valid && in_tag.pos_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      edge_decision_q1  <= in_decision;
      edge_coef_q1      <= in_coef;
      edge_gf256_q1     <= in_gf256;
      edge_poly_q1      <= in_poly;
      edge_row_q1.frame <= in_tag.frame;
      edge_row_q1.layer <= LAYER_W'(in_tag.layer);
      edge_row_q1.iter  <= in_tag.iter;
      edge_row_q1.lane  <= in_tag.lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: product
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] product;
  logic             term_valid_q2;
  logic             term_last_q2;
  logic [SYM_W-1:0] term_product_q2;
  row_id_t          term_row_q2;

  spb_gf_mul u_mul (
    .gf256  (edge_gf256_q1),
    .poly   (edge_poly_q1),
    .a      (edge_coef_q1),
    .b      (edge_decision_q1),
    .product(product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q2 <= 1'b0;
      term_last_q2  <= 1'b0;
    end else if (advance) begin
      term_valid_q2 <= edge_valid_q1;
      term_last_q2  <= edge_last_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && edge_valid_q1) begin
      term_product_q2 <= product;
      term_row_q2     <= edge_row_q1;
    end
  end

  // ---------------------------------------------------------------------------
  // Row sum
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] row_sum_q;
  logic             row_open_q;
  logic [SYM_W-1:0] row_sum;

  assign row_sum = (row_open_q ? row_sum_q : '0) ^ term_product_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
    end else if (advance && term_valid_q2) begin
      row_open_q <= !term_last_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && term_valid_q2) begin
      row_sum_q <= row_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Row result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= term_valid_q2 && term_last_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && term_valid_q2 && term_last_q2) begin
      out_satisfied <= row_sum == '0;
      out_frame     <= term_row_q2.frame;
      out_layer     <= term_row_q2.layer;
      out_iter      <= term_row_q2.iter;
      out_lane      <= term_row_q2.lane;
    end
  end

endmodule
