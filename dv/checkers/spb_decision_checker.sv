// =============================================================================
// spb_decision_checker.sv : assertions of the decision engine
// =============================================================================

module spb_decision_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           in_valid,
  input logic                           in_ready,
  input spb_msg_t                       in_u,
  input spb_msg_t                       in_c2v,
  input spb_engine_cfg_t                in_cfg,
  input logic            [TAG_BITS-1:0] in_tag,
  input logic                           out_valid,
  input logic                           out_ready,
  input logic            [   SYM_W-1:0] out_sym,
  input logic            [TAG_BITS-1:0] out_tag,
  input logic            [         1:0] out_count_q
);

  // ---------------------------------------------------------------------------
  // Edges in flight
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spb_msg_t            u;
    spb_msg_t            c2v;
    spb_engine_cfg_t     cfg;
    logic [TAG_BITS-1:0] tag;
  } edge_t;

  edge_t edge_queue [$];
  edge_t head_q;
  logic  head_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_queue.delete();
      head_known_q <= 1'b0;
    end else begin
      if (out_valid && out_ready && edge_queue.size() != 0) begin
        void'(edge_queue.pop_front());
      end
      if (in_valid && in_ready) begin
        edge_queue.push_back('{u: in_u, c2v: in_c2v, cfg: in_cfg, tag: in_tag});
      end
      head_known_q <= edge_queue.size() != 0;
      if (edge_queue.size() != 0) begin
        head_q <= edge_queue[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_u
  ) && $stable(
      in_c2v
  ) && $stable(
      in_cfg
  ) && $stable(
      in_tag
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_sym
  ) && $stable(
      out_tag
  ));

  a_in_messages :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> msg_ok(
      in_u, in_cfg.nm, in_cfg.gf256
  ) && msg_ok(
      in_c2v, in_cfg.nm, in_cfg.gf256
  ));

  a_out_edge :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> head_known_q && out_tag == head_q.tag);

  // The decision is a symbol that one of the two messages lists
  a_out_listed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && head_known_q |-> msg_lists(
      head_q.u.entry, head_q.cfg.nm, out_sym
  ) || msg_lists(
      head_q.c2v.entry, head_q.cfg.nm, out_sym
  ));

  a_out_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= 2'd2);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_nm8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(8));

  c_in_nm32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(32));

  c_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
