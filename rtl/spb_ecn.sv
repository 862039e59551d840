// =============================================================================
// spb_ecn.sv : elementary check node engine
// =============================================================================

// Steps go to the two sorter contexts in turn and leave in the same turn, so
// results come out in acceptance order. The operands are loaded straight into
// the sorter context of the turn, so the caller holds them in its own stage
// register until the handshake. Synthesis keeps the engine as a module of its
// own, so its timing and size can be read apart from the FB unit.
(* keep_hierarchy *)
module spb_ecn
  import spb_pkg::*;
  import spb_cn_pkg::*;
#(
  parameter int TAG_BITS = FB_KEY_W
) (
  input logic clk,
  input logic rst_n,

  input  logic                           in_valid,
  output logic                           in_ready,
  output logic                           in_ready_ahead,
  input  spb_msg_t                       in_a,
  input  spb_msg_t                       in_b,
  input  spb_engine_cfg_t                in_cfg,
  input  logic            [TAG_BITS-1:0] in_tag,

  output logic                    out_valid,
  input  logic                    out_ready,
  output spb_msg_t                out_msg,
  output logic     [TAG_BITS-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Turns
  // ---------------------------------------------------------------------------
  logic     [ECN_CONTEXTS-1:0]               load_valid;
  logic     [ECN_CONTEXTS-1:0]               load_ready;
  logic     [ECN_CONTEXTS-1:0]               load_ready_ahead;
  logic     [ECN_CONTEXTS-1:0]               result_valid;
  logic     [ECN_CONTEXTS-1:0]               result_ready;
  spb_msg_t [ECN_CONTEXTS-1:0]               result_msg;
  logic     [ECN_CONTEXTS-1:0][TAG_BITS-1:0] result_tag;

  spb_ecn_turn #(
    .TAG_BITS(TAG_BITS)
  ) u_turn (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_ready_ahead  (in_ready_ahead),
    .load_valid      (load_valid),
    .load_ready      (load_ready),
    .load_ready_ahead(load_ready_ahead),
    .result_valid    (result_valid),
    .result_ready    (result_ready),
    .result_msg      (result_msg),
    .result_tag      (result_tag),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_msg         (out_msg),
    .out_tag         (out_tag)
  );

  // ---------------------------------------------------------------------------
  // Sorter contexts
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < ECN_CONTEXTS; c++) begin : g_context
    spb_ecn_sorter #(
      .TAG_BITS(TAG_BITS)
    ) u_sorter (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_valid      (load_valid[c]),
      .load_ready      (load_ready[c]),
      .load_ready_ahead(load_ready_ahead[c]),
      .load_a          (in_a),
      .load_b          (in_b),
      .load_nm         (in_cfg.nm),
      .load_budget     (in_cfg.budget),
      .load_offset     (in_cfg.offset),
      .load_tag        (in_tag),
      .result_valid    (result_valid[c]),
      .result_ready    (result_ready[c]),
      .result_msg      (result_msg[c]),
      .result_tag      (result_tag[c])
    );
  end

endmodule
