// =============================================================================
// spb_vn_unit_checker.sv : assertions of the VN unit
// =============================================================================

module spb_vn_unit_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      in_valid,
  input logic                                      in_ready,
  input spb_msg_t                                  in_channel,
  input spb_msg_t        [        COL_DEG_MAX-2:0] in_sibling,
  input logic            [$clog2(COL_DEG_MAX)-1:0] in_count,
  input spb_engine_cfg_t                           in_cfg,
  input spb_edge_tag_t                             in_tag,
  input logic                                      out_valid,
  input logic                                      out_ready,
  input spb_msg_t                                  out_msg,
  input spb_edge_tag_t                             out_tag,
  input logic            [        VN_PER_LANE-1:0] chain_busy_q,
  input logic            [        VN_PER_LANE-1:0] engine_out_valid,
  input logic            [        VN_PER_LANE-1:0] engine_out_final,
  input logic                                      order_push,
  input logic                                      order_push_ready,
  input logic                                      order_pop,
  input logic                                      order_head_valid
);

  // ---------------------------------------------------------------------------
  // Edges in flight, in order
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spb_engine_cfg_t cfg;
    spb_edge_tag_t   tag;
  } edge_t;

  edge_t edge_queue [$];
  edge_t head_edge_q;
  logic  head_known_q;
  logic  siblings_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_queue.delete();
      head_known_q <= 1'b0;
    end else begin
      if (out_valid && out_ready && edge_queue.size() != 0) begin
        void'(edge_queue.pop_front());
      end
      if (in_valid && in_ready) begin
        edge_queue.push_back('{cfg: in_cfg, tag: in_tag});
      end
      head_known_q <= edge_queue.size() != 0;
      if (edge_queue.size() != 0) begin
        head_edge_q <= edge_queue[0];
      end
    end
  end

  always_comb begin
    siblings_ok = 1'b1;
    for (int i = 0; i < COL_DEG_MAX - 1; i++) begin
      if (i < int'(in_count) && !msg_ok(in_sibling[i], in_cfg.nm, in_cfg.gf256)) begin
        siblings_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_channel
  ) && $stable(
      in_sibling
  ) && $stable(
      in_count
  ) && $stable(
      in_cfg
  ) && $stable(
      in_tag
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_msg
  ) && $stable(
      out_tag
  ));

  a_in_messages :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> msg_ok(
      in_channel, in_cfg.nm, in_cfg.gf256
  ) && siblings_ok);

  a_out_edge :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> head_known_q);

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && head_known_q |-> out_tag == head_edge_q.tag);

  a_out_msg :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && head_known_q |-> msg_ok(
      out_msg, head_edge_q.cfg.nm, head_edge_q.cfg.gf256
  ));

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready);

  a_order_filled :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_head_valid);

  // An intermediate result only exists while its edge holds the engine
  for (genvar s = 0; s < VN_PER_LANE; s++) begin : g_engine
    a_chain_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_out_valid[s] && !engine_out_final[s] |-> chain_busy_q[s]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

  // in_ready includes order_push_ready, so a full queue shows as
  // order_push_ready low and never as a push into it.
  c_order_full :
  cover property (@(posedge clk) disable iff (!rst_n) !order_push_ready);

endmodule
