// =============================================================================
// spb_vn_checker.sv : assertions of the VN engine
// =============================================================================

module spb_vn_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
#(
  parameter int TAG_BITS = EDGE_TAG_W
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      in_valid,
  input logic                                      in_ready,
  input spb_msg_t                                  in_a,
  input spb_msg_t                                  in_b,
  input spb_engine_cfg_t                           in_cfg,
  input logic            [TAG_BITS-1:0]            in_tag,
  input logic                                      out_valid,
  input logic                                      out_ready,
  input spb_msg_t                                  out_msg,
  input logic            [TAG_BITS-1:0]            out_tag,
  input logic                                      advance,
  input logic                                      step_done_q,
  input logic                                      comp_pending_q,
  input logic            [    NM_MAX:0]            cell_valid_q,
  input logic            [    NM_MAX:0][SUM_W-1:0] cell_cost_q
);

  // ---------------------------------------------------------------------------
  // Configuration of the step at the output
  // ---------------------------------------------------------------------------
  spb_engine_cfg_t cfg_queue [$];
  logic [NM_W-1:0] head_nm_q;
  logic            head_gf256_q;
  logic            head_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_queue.delete();
      head_known_q <= 1'b0;
    end else begin
      if (out_valid && out_ready && cfg_queue.size() != 0) begin
        void'(cfg_queue.pop_front());
      end
      if (in_valid && in_ready) begin
        cfg_queue.push_back(in_cfg);
      end
      head_known_q <= cfg_queue.size() != 0;
      if (cfg_queue.size() != 0) begin
        head_nm_q    <= cfg_queue[0].nm;
        head_gf256_q <= cfg_queue[0].gf256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter cells
  // ---------------------------------------------------------------------------
  logic cells_ok;

  always_comb begin
    cells_ok = 1'b1;
    for (int i = 1; i <= NM_MAX; i++) begin
      if (cell_valid_q[i] && !(cell_valid_q[i-1] && cell_cost_q[i-1] <= cell_cost_q[i])) begin
        cells_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_a
  ) && $stable(
      in_b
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

  a_in_operands :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> msg_ok(
      in_a, in_cfg.nm, in_cfg.gf256
  ) && msg_ok(
      in_b, in_cfg.nm, in_cfg.gf256
  ));

  a_out_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> head_known_q);

  a_out_msg :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && head_known_q |-> msg_ok(
      out_msg, head_nm_q, head_gf256_q
  ));

  // A result is never written over one that has not been taken
  a_out_free :
  assert property (@(posedge clk) disable iff (!rst_n) advance && (step_done_q || comp_pending_q) |-> !out_valid);

  a_cells_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) cells_ok);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_nm8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(8));

  c_in_nm32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(32));

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
