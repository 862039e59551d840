// =============================================================================
// m013_syndrome.sv : row check miter for mutant M013
// =============================================================================

// The original and the mutant share every input and start from a reset, with
// the registers outside the reset free in each copy. Rows hold at least two
// edges (ROW_WEIGHT), which is assumed on the input, so two pipeline entries
// in a row never both end a row. Data outputs count only while out_valid is
// high. The outputs are proved equal by k-induction from the reset (depth in
// m013.sby).
module m013_syndrome
  import spb_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                in_valid,
  input  logic [SYM_W-1:0]    in_decision,
  input  logic [SYM_W-1:0]    in_coef,
  input  logic                in_gf256,
  input  logic [POLY_W-1:0]   in_poly,
  input  spb_edge_tag_t       in_tag,
  input  logic                out_ready
);

  logic               gold_in_ready;
  logic               gold_out_valid;
  logic               gold_out_satisfied;
  logic [FRAME_W-1:0] gold_out_frame;
  logic [LAYER_W-1:0] gold_out_layer;
  logic [ITER_W-1:0]  gold_out_iter;
  logic [2:0]         gold_out_lane;
  logic               mut_in_ready;
  logic               mut_out_valid;
  logic               mut_out_satisfied;
  logic [FRAME_W-1:0] mut_out_frame;
  logic [LAYER_W-1:0] mut_out_layer;
  logic [ITER_W-1:0]  mut_out_iter;
  logic [2:0]         mut_out_lane;

  spb_syndrome u_gold (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (gold_in_ready),
    .in_decision   (in_decision),
    .in_coef       (in_coef),
    .in_gf256      (in_gf256),
    .in_poly       (in_poly),
    .in_tag        (in_tag),
    .out_valid     (gold_out_valid),
    .out_ready     (out_ready),
    .out_satisfied (gold_out_satisfied),
    .out_frame     (gold_out_frame),
    .out_layer     (gold_out_layer),
    .out_iter      (gold_out_iter),
    .out_lane      (gold_out_lane)
  );

  spb_syndrome_mutant u_mut (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (mut_in_ready),
    .in_decision   (in_decision),
    .in_coef       (in_coef),
    .in_gf256      (in_gf256),
    .in_poly       (in_poly),
    .in_tag        (in_tag),
    .out_valid     (mut_out_valid),
    .out_ready     (out_ready),
    .out_satisfied (mut_out_satisfied),
    .out_frame     (mut_out_frame),
    .out_layer     (mut_out_layer),
    .out_iter      (mut_out_iter),
    .out_lane      (mut_out_lane)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, rows of two edges or more
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic prev_last_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_last_q <= 1'b0;
    end else if (gold_in_ready) begin
      prev_last_q <= in_valid && in_tag.pos_last;
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    assume (!(in_valid && gold_in_ready && in_tag.pos_last && prev_last_q));
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold_in_ready == mut_in_ready);
    assert (gold_out_valid == mut_out_valid);
    if (gold_out_valid) begin
      assert (gold_out_satisfied == mut_out_satisfied);
      assert (gold_out_frame == mut_out_frame);
      assert (gold_out_layer == mut_out_layer);
      assert (gold_out_iter == mut_out_iter);
      assert (gold_out_lane == mut_out_lane);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The reset registers agree from the start, the others wherever their
  // stage holds an edge, an open row or a result.
  `define SAME(name) (u_gold.name == u_mut.name)

  logic control_same;
  logic edge_same;
  logic term_same;
  logic data_same;

  assign control_same = `SAME(edge_valid_q1) && `SAME(edge_last_q1) && `SAME(term_valid_q2)
                     && `SAME(term_last_q2) && `SAME(row_open_q) && `SAME(out_valid);
  assign edge_same    = `SAME(edge_decision_q1) && `SAME(edge_coef_q1) && `SAME(edge_gf256_q1)
                     && `SAME(edge_poly_q1) && `SAME(edge_row_q1);
  assign term_same    = `SAME(term_product_q2) && `SAME(term_row_q2);
  assign data_same    = `SAME(out_satisfied) && `SAME(out_frame) && `SAME(out_layer)
                     && `SAME(out_iter) && `SAME(out_lane);

  always_comb begin
    assert (control_same);
    assert (!u_gold.edge_valid_q1 || edge_same);
    assert (!u_gold.term_valid_q2 || term_same);
    assert (!u_gold.row_open_q || `SAME(row_sum_q));
    assert (!gold_out_valid || data_same);
    assert (prev_last_q == u_gold.edge_last_q1);
    assert (!(u_gold.edge_last_q1 && u_gold.term_last_q2));
    assert (!(gold_out_valid && u_gold.term_last_q2));
    assert (!u_gold.term_last_q2 || u_gold.term_valid_q2);
    assert (!u_gold.edge_last_q1 || u_gold.edge_valid_q1);
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb begin
    cover (gold_out_valid && !out_ready && u_gold.term_valid_q2 && in_valid);
    cover (gold_out_valid && out_ready && gold_out_satisfied && u_gold.term_valid_q2);
    cover (gold_out_valid && out_ready && !gold_out_satisfied);
  end

  `undef SAME

endmodule
