// =============================================================================
// m010_vn_engine.sv : VN engine miter for mutant M010
// =============================================================================

// The original and the mutant share every input and their first state. Steps
// carry a legal n_m (8 to 32, HEADER rule), because the normalize stage reads
// cell n_m. Until the first step after a reset the mutant's A count is all
// ones where the original has zero. No pair is fed then, so only the fields
// of invalid candidates differ, and no stage reads those.
module m010_vn_engine
  import spb_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                in_valid,
  input  spb_msg_t            in_a,
  input  spb_msg_t            in_b,
  input  spb_engine_cfg_t     in_cfg,
  input  logic [TAG_BITS-1:0] in_tag,
  input  logic                out_ready
);

  typedef struct packed {
    logic                in_ready;
    logic                out_valid;
    spb_msg_t            out_msg;
    logic [TAG_BITS-1:0] out_tag;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  spb_vn_engine #(
    .TAG_BITS (TAG_BITS)
  ) u_gold (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (gold.in_ready),
    .in_a      (in_a),
    .in_b      (in_b),
    .in_cfg    (in_cfg),
    .in_tag    (in_tag),
    .out_valid (gold.out_valid),
    .out_ready (out_ready),
    .out_msg   (gold.out_msg),
    .out_tag   (gold.out_tag)
  );

  spb_vn_engine_mutant #(
    .TAG_BITS (TAG_BITS)
  ) u_mut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (mutant.in_ready),
    .in_a      (in_a),
    .in_b      (in_b),
    .in_cfg    (in_cfg),
    .in_tag    (in_tag),
    .out_valid (mutant.out_valid),
    .out_ready (out_ready),
    .out_msg   (mutant.out_msg),
    .out_tag   (mutant.out_tag)
  );

  // ---------------------------------------------------------------------------
  // Start and legal input
  // ---------------------------------------------------------------------------
  localparam logic [NM_W-1:0] NM_LOW  = NM_W'(NM_MIN);
  localparam logic [NM_W-1:0] NM_HIGH = NM_W'(NM_MAX);

  logic first_q = 1'b1;
  logic loaded_q = 1'b0;    // a step has copied its fields to the sorter

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (u_gold.advance && u_gold.pair_first_q4) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (in_valid && gold.in_ready) begin
      assume (in_cfg.nm >= NM_LOW && in_cfg.nm <= NM_HIGH);
    end
  end

  `define SAME(name) (u_gold.name == u_mut.name)

  logic context_same;
  logic lookup_same;
  logic sorter_same;
  logic output_same;
  logic idle_since_reset;
  logic [1:0] operand_same;
  logic [1:0] candidate_same;
  logic       low_same;
  logic       high_same;

  assign context_same = `SAME(ctx_a_entry_q) && `SAME(ctx_b_entry_q) && `SAME(ctx_a_comp_q) && `SAME(ctx_b_comp_q)
                     && `SAME(ctx_b_live_q) && `SAME(ctx_b_listed_q) && `SAME(ctx_nm_q) && `SAME(ctx_offset_q)
                     && `SAME(ctx_tag_q) && `SAME(ctx_pairs_left_q) && `SAME(ctx_first_q);
  assign lookup_same  = `SAME(look_match_q1) && `SAME(look_valid_q1) && `SAME(look_mixed_q1)
                     && `SAME(look_first_q1) && `SAME(look_last_q1) && `SAME(look_a_comp_q1) && `SAME(look_b_comp_q1)
                     && ((`SAME(look_is_a_q1) && `SAME(look_entry_q1))
                         || (u_gold.look_valid_q1 == '0 && !u_gold.look_mixed_q1 && u_gold.look_match_q1 == '0));
  assign sorter_same  = `SAME(op_b_comp_q2) && `SAME(op_first_q2) && `SAME(op_last_q2)
                     && `SAME(cost_first_q3) && `SAME(cost_last_q3) && `SAME(pair_first_q4) && `SAME(pair_last_q4)
                     && `SAME(cell_valid_q) && `SAME(cell_cost_q) && `SAME(cell_sym_q);
  assign output_same  = `SAME(step_nm_q) && `SAME(step_offset_q) && `SAME(step_comp_sum_q) && `SAME(step_tag_q)
                     && `SAME(step_done_q) && `SAME(comp_spread_q) && `SAME(comp_offset_q) && `SAME(comp_pending_q)
                     && `SAME(out_valid) && `SAME(stall_q) && `SAME(out_msg) && `SAME(out_tag);

  // Invalid candidates may differ in their other fields
  for (genvar j = 0; j < 2; j++) begin : g_slot
    assign operand_same[j]   = `SAME(op_operand_q2[j].valid)
                            && (!u_gold.op_operand_q2[j].valid || `SAME(op_operand_q2[j]));
    assign candidate_same[j] = `SAME(cost_cand_q3[j].valid)
                            && (!u_gold.cost_cand_q3[j].valid || `SAME(cost_cand_q3[j]));
  end

  assign low_same  = `SAME(pair_low_q4.valid) && (!u_gold.pair_low_q4.valid || `SAME(pair_low_q4));
  assign high_same = `SAME(pair_high_q4.valid) && (!u_gold.pair_high_q4.valid || `SAME(pair_high_q4));

  // No step taken since the last reset
  assign idle_since_reset = u_gold.ctx_a_left_q == '0 && u_mut.ctx_a_left_q == '1 && u_gold.ctx_pairs_left_q == '0;

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (context_same && lookup_same && sorter_same && output_same && operand_same == '1 && candidate_same == '1
              && low_same && high_same);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and lemmas
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold == mutant);
    assert (context_same);
    assert (lookup_same);
    assert (sorter_same);
    assert (output_same);
    assert (operand_same == '1);
    assert (candidate_same == '1);
    assert (low_same);
    assert (high_same);
    assert (`SAME(ctx_a_left_q) || idle_since_reset);
  end

  // Legal n_m from the context to the normalize stage
  logic busy;
  logic [NM_W-1:0] nm;
  logic [NM_W-1:0] left;

  assign busy = u_gold.ctx_pairs_left_q != '0;
  assign nm   = u_gold.ctx_nm_q;
  assign left = u_gold.ctx_pairs_left_q;

  always_comb begin
    if (busy) begin
      assert (nm >= NM_LOW && nm <= NM_HIGH && left <= nm);
    end
    assert (u_gold.ctx_first_q == (busy && left == nm));
    assert (u_gold.look_first_q1 == (busy && left == nm - NM_W'(1)));
    assert (u_gold.op_first_q2 == (busy && left == nm - NM_W'(2)));
    assert (u_gold.cost_first_q3 == (busy && left == nm - NM_W'(3)));
    assert (u_gold.pair_first_q4 == (busy && left == nm - NM_W'(4)));
    if (busy && left <= nm - NM_W'(5)) begin
      assert (loaded_q);
    end
    if (u_gold.look_last_q1 || u_gold.op_last_q2 || u_gold.cost_last_q3 || u_gold.pair_last_q4 || u_gold.step_done_q) begin
      assert (loaded_q);
    end
    if (loaded_q) begin
      assert (u_gold.step_nm_q >= NM_LOW && u_gold.step_nm_q <= NM_HIGH);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb begin
    cover (!first_q && idle_since_reset && in_valid && gold.in_ready);
    cover (gold.out_valid && out_ready && u_gold.step_nm_q == NM_LOW);
  end

  `undef SAME

endmodule
