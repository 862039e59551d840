// =============================================================================
// spb_gf_perm_checker.sv : assertions of the GF permutation
// =============================================================================

module spb_gf_perm_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    in_valid,
  input logic                    in_ready,
  input spb_msg_t                in_msg,
  input logic     [   SYM_W-1:0] in_coef,
  input logic                    in_gf256,
  input logic     [  POLY_W-1:0] in_poly,
  input logic     [TAG_BITS-1:0] in_tag,
  input logic                    out_valid,
  input logic                    out_ready,
  input spb_msg_t                out_msg,
  input logic     [TAG_BITS-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Requests in flight
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spb_msg_t            msg;
    logic                gf256;
    logic [TAG_BITS-1:0] tag;
  } request_t;

  request_t request_queue [$];
  request_t head_q;
  logic     head_known_q;
  logic     costs_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_queue.delete();
      head_known_q <= 1'b0;
    end else begin
      if (out_valid && out_ready && request_queue.size() != 0) begin
        void'(request_queue.pop_front());
      end
      if (in_valid && in_ready) begin
        request_queue.push_back('{msg: in_msg, gf256: in_gf256, tag: in_tag});
      end
      head_known_q <= request_queue.size() != 0;
      if (request_queue.size() != 0) begin
        head_q <= request_queue[0];
      end
    end
  end

  // Costs and compensation pass, and a symbol of the field stays in the field
  always_comb begin
    costs_kept = out_msg.comp == head_q.msg.comp && out_tag == head_q.tag;
    for (int k = 0; k < NM_MAX; k++) begin
      if (out_msg.entry[k].cost != head_q.msg.entry[k].cost) begin
        costs_kept = 1'b0;
      end
      if (int'(head_q.msg.entry[k].sym) < field_size(
              head_q.gf256
          ) && int'(out_msg.entry[k].sym) >= field_size(
              head_q.gf256
          )) begin
        costs_kept = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_msg
  ) && $stable(
      in_coef
  ) && $stable(
      in_gf256
  ) && $stable(
      in_poly
  ) && $stable(
      in_tag
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_msg
  ) && $stable(
      out_tag
  ));

  a_in_coef :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_coef != '0 && int'(in_coef) < field_size(
      in_gf256
  ));

  a_out_request :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> head_known_q);

  a_out_costs :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && head_known_q |-> costs_kept);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_gf64 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && !in_gf256);

  c_in_gf256 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_gf256);

  c_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
