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

  localparam int CONTEXTS = 2;

  // ---------------------------------------------------------------------------
  // Input turn
  // ---------------------------------------------------------------------------
  // in_ready_ahead: a step presented ECN_LOAD_AHEAD cycles later is taken at
  // once, provided no other step is taken in between.
  logic                turn_in_q;
  logic                turn_out_q;
  logic [CONTEXTS-1:0] load_valid;
  logic [CONTEXTS-1:0] load_ready;
  logic [CONTEXTS-1:0] load_ready_ahead;
  logic                in_take;

  assign in_ready       = load_ready[turn_in_q];
  assign in_ready_ahead = load_ready_ahead[turn_in_q];
  assign in_take        = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_in_q <= 1'b0;
    end else begin
      if (in_take) begin
        turn_in_q <= !turn_in_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter contexts
  // ---------------------------------------------------------------------------
  logic     [CONTEXTS-1:0]            result_valid;
  logic     [CONTEXTS-1:0]            result_ready;
  spb_msg_t [CONTEXTS-1:0]            result_msg;
  logic     [CONTEXTS-1:0][TAG_BITS-1:0] result_tag;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    localparam logic TURN = 1'(c);

    assign load_valid[c]   = in_valid && (turn_in_q == TURN);
    assign result_ready[c] = out_ready && (turn_out_q == TURN);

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

  // ---------------------------------------------------------------------------
  // Output in turn
  // ---------------------------------------------------------------------------
  assign out_valid = result_valid[turn_out_q];
  assign out_msg   = result_msg[turn_out_q];
  assign out_tag   = result_tag[turn_out_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_out_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      turn_out_q <= !turn_out_q;
    end
  end

endmodule
