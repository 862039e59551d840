// =============================================================================
// spb_edge_fetch_checker.sv : assertions of the edge fetch
// =============================================================================

module spb_edge_fetch_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            start,
  input logic            flush,
  input logic            idle,
  input logic            et_req_valid,
  input logic            et_req_ready,
  input logic            et_rsp_valid,
  input logic            pend_valid,
  input logic            rsp_word,
  input logic            rsp_link1,
  input logic            rsp_link2,
  input logic            rsp_mask,
  input logic            word_ready,
  input logic            link1_ready,
  input logic            link2_ready,
  input logic            mask_ready,
  input logic            out_valid,
  input logic            out_ready,
  input spb_fetch_edge_t out_edge
);

  // Every response has its request, and credits keep room for it
  a_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) et_rsp_valid |-> pend_valid);

  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_word |-> word_ready);

  a_link1_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_link1 |-> link1_ready);

  a_link2_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_link2 |-> link2_ready);

  a_mask_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_mask |-> mask_ready);

  // The edge-table answers exactly two cycles after the handshake
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) et_req_valid && et_req_ready |-> ##2 et_rsp_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);

  // A flush drops the edges of a finished frame on purpose
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_edge
  ));

  // Siblings of the first iteration come earlier in the table
  a_first_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_edge.iter == '0 && out_edge.sib_count != '0 |-> out_edge.sib[0] < out_edge.edge_id);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!rst_n) flush && !idle);

endmodule
