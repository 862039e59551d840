// =============================================================================
// spb_syndrome_checker.sv : assertions of the row check
// =============================================================================

module spb_syndrome_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        in_valid,
  input logic                        in_ready,
  input logic          [  SYM_W-1:0] in_decision,
  input logic          [  SYM_W-1:0] in_coef,
  input logic                        in_gf256,
  input logic          [ POLY_W-1:0] in_poly,
  input spb_edge_tag_t               in_tag,
  input logic                        out_valid,
  input logic                        out_ready,
  input logic                        out_satisfied,
  input logic          [FRAME_W-1:0] out_frame,
  input logic          [LAYER_W-1:0] out_layer,
  input logic          [ ITER_W-1:0] out_iter,
  input logic          [        2:0] out_lane
);

  // ---------------------------------------------------------------------------
  // Row ends in flight
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0]  iter;
    logic [2:0]         lane;
  } row_id_t;

  row_id_t row_queue [$];
  row_id_t head_q;
  logic    head_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_queue.delete();
      head_known_q <= 1'b0;
    end else begin
      if (out_valid && out_ready && row_queue.size() != 0) begin
        void'(row_queue.pop_front());
      end
      if (in_valid && in_ready && in_tag.pos_last) begin
        row_queue.push_back('{frame: in_tag.frame, layer: in_tag.layer, iter: in_tag.iter, lane: in_tag.lane});
      end
      head_known_q <= row_queue.size() != 0;
      if (row_queue.size() != 0) begin
        head_q <= row_queue[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_decision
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
      out_satisfied
  ) && $stable(
      out_frame
  ) && $stable(
      out_layer
  ) && $stable(
      out_iter
  ) && $stable(
      out_lane
  ));

  a_in_symbols :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_coef != '0 && int'(in_coef) < field_size(
      in_gf256
  ) && int'(in_decision) < field_size(
      in_gf256
  ));

  a_out_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> head_known_q && out_frame == head_q.frame && out_layer == head_q.layer
                  && out_iter == head_q.iter && out_lane == head_q.lane);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_gf64 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && !in_gf256);

  c_in_gf256 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_gf256);

  c_layer_satisfied :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && out_satisfied);

  c_layer_unsatisfied :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && !out_satisfied);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
