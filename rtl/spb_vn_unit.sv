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
  localparam int SIBLINGS = COL_DEG_MAX - 1;
  localparam int COUNT_W = $clog2(COL_DEG_MAX);
  localparam int SOURCE_W = $clog2(ENGINES + 1);
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_AW = $clog2(ORDER_DEPTH);

  localparam logic [SOURCE_W-1:0] SOURCE_BYPASS = SOURCE_W'(ENGINES);
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [ORDER_AW:0] ORDER_FULL = (ORDER_AW + 1)'(ORDER_DEPTH);

  // Engine tag: the edge tag and whether the step is the last of its edge
  typedef struct packed {
    logic          final_step;
    spb_edge_tag_t edge_tag;
  } step_tag_t;

  localparam int STEP_TAG_W = $bits(step_tag_t);

  // ---------------------------------------------------------------------------
  // Engines and their chains
  // ---------------------------------------------------------------------------
  // An edge with more than one sibling stays on its engine. Each intermediate
  // result goes straight back into the engine with the next sibling, so the
  // engine takes no other edge until the last step of the chain is accepted.
  logic [ENGINES-1:0]                    engine_in_valid;
  logic [ENGINES-1:0]                    engine_in_ready;
  spb_msg_t [ENGINES-1:0]                engine_in_a;
  spb_msg_t [ENGINES-1:0]                engine_in_b;
  spb_engine_cfg_t [ENGINES-1:0]         engine_in_cfg;
  step_tag_t [ENGINES-1:0]               engine_in_tag;
  logic [ENGINES-1:0]                    engine_out_valid;
  logic [ENGINES-1:0]                    engine_out_ready;
  spb_msg_t [ENGINES-1:0]                engine_out_msg;
  step_tag_t [ENGINES-1:0]               engine_out_tag;
  logic [ENGINES-1:0]                    engine_out_final;

  logic [ENGINES-1:0]                    chain_busy_q;
  logic [ENGINES-1:0][COUNT_W-1:0]       chain_left_q;
  spb_msg_t [ENGINES-1:0][SIBLINGS-2:0]  chain_sibling_q;
  spb_engine_cfg_t [ENGINES-1:0]         chain_cfg_q;
  spb_edge_tag_t [ENGINES-1:0]           chain_tag_q;
  logic [ENGINES-1:0]                    chain_step;
  logic [ENGINES-1:0]                    merge_take;

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0]          engine_free;
  logic                        any_free;
  logic [SOURCE_W-1:0]         dispatch_engine;
  logic                        edge_needs_engine;
  logic                        order_push_ready;
  logic                        bypass_valid_q;
  logic                        bypass_take;
  logic                        in_accept;
  logic                        dispatch_fire;

  assign engine_free = ~chain_busy_q & engine_in_ready;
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
  assign in_ready          = order_push_ready
                          && (edge_needs_engine ? any_free : (!bypass_valid_q || bypass_take));
  assign in_accept         = in_valid && in_ready;
  assign dispatch_fire     = in_accept && edge_needs_engine;

  // ---------------------------------------------------------------------------
  // Engine inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      engine_out_final[s] = engine_out_tag[s].final_step;
    end
  end

  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      if (chain_busy_q[s]) begin
        engine_in_valid[s]          = engine_out_valid[s] && !engine_out_final[s];
        engine_in_a[s]              = engine_out_msg[s];
        engine_in_b[s]              = chain_sibling_q[s][0];
        engine_in_cfg[s]            = chain_cfg_q[s];
        engine_in_tag[s].final_step = chain_left_q[s] == COUNT_ONE;
        engine_in_tag[s].edge_tag   = chain_tag_q[s];
      end else begin
        engine_in_valid[s]          = dispatch_fire && (int'(dispatch_engine) == s);
        engine_in_a[s]              = in_channel;
        engine_in_b[s]              = in_sibling[0];
        engine_in_cfg[s]            = in_cfg;
        engine_in_tag[s].final_step = in_count == COUNT_ONE;
        engine_in_tag[s].edge_tag   = in_tag;
      end

      chain_step[s]       = chain_busy_q[s] && engine_in_valid[s] && engine_in_ready[s];
      engine_out_ready[s] = engine_out_final[s] ? merge_take[s] : chain_step[s];
    end
  end

  for (genvar s = 0; s < ENGINES; s++) begin : g_engine
    spb_vn_engine #(
      .TAG_BITS(STEP_TAG_W)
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
  // Chain state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_busy_q <= '0;
      chain_left_q <= '0;
    end else begin
      for (int s = 0; s < ENGINES; s++) begin
        if (engine_in_valid[s] && engine_in_ready[s]) begin
          chain_busy_q[s] <= !engine_in_tag[s].final_step;
          chain_left_q[s] <= chain_busy_q[s] ? chain_left_q[s] - COUNT_ONE
                                             : in_count - COUNT_ONE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ENGINES; s++) begin
      if (engine_in_valid[s] && engine_in_ready[s]) begin
        if (chain_busy_q[s]) begin
          chain_sibling_q[s][0] <= chain_sibling_q[s][1];
        end else begin
          chain_sibling_q[s] <= in_sibling[SIBLINGS-1:1];
          chain_cfg_q[s]     <= in_cfg;
          chain_tag_q[s]     <= in_tag;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bypass for columns of weight 1
  // ---------------------------------------------------------------------------
  spb_msg_t      bypass_msg_q;
  spb_edge_tag_t bypass_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
    end else if (in_accept && !edge_needs_engine) begin
      bypass_valid_q <= 1'b1;
    end else if (bypass_take) begin
      bypass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept && !edge_needs_engine) begin
      bypass_msg_q <= in_channel;
      bypass_tag_q <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge order
  // ---------------------------------------------------------------------------
  logic [SOURCE_W-1:0] order_source_q [ORDER_DEPTH];
  logic [ORDER_AW-1:0] order_head_q;
  logic [ORDER_AW-1:0] order_tail_q;
  logic [ORDER_AW:0]   order_count_q;
  logic [SOURCE_W-1:0] order_push_source;
  logic                order_head_valid;
  logic [SOURCE_W-1:0] order_head_source;
  logic                order_pop;

  assign order_push_source = edge_needs_engine ? dispatch_engine : SOURCE_BYPASS;
  assign order_push_ready  = order_count_q != ORDER_FULL;
  assign order_head_valid  = order_count_q != '0;
  assign order_head_source = order_source_q[order_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (in_accept) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + (ORDER_AW + 1)'(in_accept) - (ORDER_AW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      order_source_q[order_tail_q] <= order_push_source;
    end
  end

  // ---------------------------------------------------------------------------
  // Output merge
  // ---------------------------------------------------------------------------
  logic          merge_valid;
  spb_msg_t      merge_msg;
  spb_edge_tag_t merge_tag;
  logic          merge_load;

  always_comb begin
    merge_valid = order_head_valid && (order_head_source == SOURCE_BYPASS) && bypass_valid_q;
    merge_msg   = bypass_msg_q;
    merge_tag   = bypass_tag_q;
    for (int s = 0; s < ENGINES; s++) begin
      if (int'(order_head_source) == s) begin
        merge_valid = order_head_valid && engine_out_valid[s] && engine_out_final[s];
        merge_msg   = engine_out_msg[s];
        merge_tag   = engine_out_tag[s].edge_tag;
      end
    end
  end

  assign merge_load  = merge_valid && (!out_valid || out_ready);
  assign order_pop   = merge_load;
  assign bypass_take = merge_load && (order_head_source == SOURCE_BYPASS);

  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      merge_take[s] = merge_load && (int'(order_head_source) == s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load) begin
      out_msg <= merge_msg;
      out_tag <= merge_tag;
    end
  end

endmodule
