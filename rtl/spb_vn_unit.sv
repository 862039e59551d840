// =============================================================================
// spb_vn_unit.sv : variable-to-check messages of one lane
// =============================================================================

module spb_vn_unit
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                                      in_valid,
  output logic                                      in_ready,
  input  spb_msg_t                                  in_channel,
  input  spb_msg_t        [        COL_DEG_MAX-2:0] in_sibling,
  input  logic            [$clog2(COL_DEG_MAX)-1:0] in_count,
  input  spb_engine_cfg_t                           in_cfg,
  input  spb_edge_tag_t                             in_tag,

  output logic          out_valid,
  input  logic          out_ready,
  output spb_msg_t      out_msg,
  output spb_edge_tag_t out_tag
);

  localparam int ENGINES = VN_PER_LANE;
  localparam int SOURCE_W = $clog2(ENGINES + 1);

  localparam logic [SOURCE_W-1:0] SOURCE_BYPASS = SOURCE_W'(ENGINES);

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0]  chain_busy;
  logic [ENGINES-1:0]  engine_in_ready;
  logic [ENGINES-1:0]  engine_free;
  logic                any_free;
  logic [SOURCE_W-1:0] dispatch_engine;
  logic                edge_needs_engine;
  logic                order_push_ready;
  logic                bypass_free;
  logic                in_accept;
  logic                dispatch_fire;

  assign engine_free = ~chain_busy & engine_in_ready;
  assign any_free    = |engine_free;

  always_comb begin
    dispatch_engine = '0;
    for (int s = ENGINES - 1; s >= 0; s--) begin
      if (engine_free[s]) begin
        dispatch_engine = SOURCE_W'(s);
      end
    end
  end

  assign edge_needs_engine = in_count != '0;
  assign in_ready          = order_push_ready && (edge_needs_engine ? any_free : bypass_free);
  assign in_accept         = in_valid && in_ready;
  assign dispatch_fire     = in_accept && edge_needs_engine;

  // ---------------------------------------------------------------------------
  // Engines and their chains
  // ---------------------------------------------------------------------------
  logic             [ENGINES-1:0] engine_in_valid;
  spb_msg_t         [ENGINES-1:0] engine_in_a;
  spb_msg_t         [ENGINES-1:0] engine_in_b;
  spb_engine_cfg_t  [ENGINES-1:0] engine_in_cfg;
  spb_vn_step_tag_t [ENGINES-1:0] engine_in_tag;
  logic             [ENGINES-1:0] engine_out_valid;
  logic             [ENGINES-1:0] engine_out_ready;
  spb_msg_t         [ENGINES-1:0] engine_out_msg;
  spb_vn_step_tag_t [ENGINES-1:0] engine_out_tag;
  logic             [ENGINES-1:0] engine_out_final;
  spb_edge_tag_t    [ENGINES-1:0] engine_out_edge_tag;
  logic             [ENGINES-1:0] merge_take;

  for (genvar s = 0; s < ENGINES; s++) begin : g_engine
    assign engine_out_final[s]    = engine_out_tag[s].final_step;
    assign engine_out_edge_tag[s] = engine_out_tag[s].edge_tag;

    spb_vn_chain u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .edge_valid      (dispatch_fire && (int'(dispatch_engine) == s)),
      .edge_channel    (in_channel),
      .edge_sibling    (in_sibling),
      .edge_count      (in_count),
      .edge_cfg        (in_cfg),
      .edge_tag        (in_tag),
      .engine_in_valid (engine_in_valid[s]),
      .engine_in_ready (engine_in_ready[s]),
      .engine_in_a     (engine_in_a[s]),
      .engine_in_b     (engine_in_b[s]),
      .engine_in_cfg   (engine_in_cfg[s]),
      .engine_in_final (engine_in_tag[s].final_step),
      .engine_in_tag   (engine_in_tag[s].edge_tag),
      .engine_out_valid(engine_out_valid[s]),
      .engine_out_ready(engine_out_ready[s]),
      .engine_out_msg  (engine_out_msg[s]),
      .engine_out_final(engine_out_final[s]),
      .merge_take      (merge_take[s]),
      .chain_busy      (chain_busy[s])
    );

    spb_vn_engine #(
      .TAG_BITS(VN_STEP_TAG_W)
    ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (engine_in_valid[s]),
      .in_ready (engine_in_ready[s]),
      .in_a     (engine_in_a[s]),
      .in_b     (engine_in_b[s]),
      .in_cfg   (engine_in_cfg[s]),
      .in_tag   (engine_in_tag[s]),
      .out_valid(engine_out_valid[s]),
      .out_ready(engine_out_ready[s]),
      .out_msg  (engine_out_msg[s]),
      .out_tag  (engine_out_tag[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Edge order and output
  // ---------------------------------------------------------------------------
  logic order_pop;
  logic order_head_valid;

  spb_vn_merge #(
    .ENGINES(ENGINES)
  ) u_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .order_push       (in_accept),
    .order_push_ready (order_push_ready),
    .order_push_source(edge_needs_engine ? dispatch_engine : SOURCE_BYPASS),
    .bypass_msg       (in_channel),
    .bypass_tag       (in_tag),
    .bypass_free      (bypass_free),
    .engine_out_valid (engine_out_valid),
    .engine_out_final (engine_out_final),
    .engine_out_msg   (engine_out_msg),
    .engine_out_tag   (engine_out_edge_tag),
    .merge_take       (merge_take),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_msg          (out_msg),
    .out_tag          (out_tag),
    .order_pop        (order_pop),
    .order_head_valid (order_head_valid)
  );

endmodule
