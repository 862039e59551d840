// =============================================================================
// spb_fb_unit_checker.sv : forward-backward unit protocol and row checks
// =============================================================================

module spb_fb_unit_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic            in_valid,
  input logic            in_ready,
  input spb_msg_t        in_msg,
  input spb_engine_cfg_t in_cfg,
  input spb_edge_tag_t   in_tag,
  input logic            out_valid,
  input logic            out_ready,
  input spb_msg_t        out_msg,
  input spb_edge_tag_t   out_tag,

  input logic                                               in_take,
  input logic [FB_INDEX_W-1:0]                              in_index,
  input logic [ FB_SLOT_W-1:0]                              in_slot,
  input logic [   FB_ROWS-1:0]                              row_active_q,
  input logic [   FB_ROWS-1:0]                              row_open_q,
  input logic [   FB_ROWS-1:0][    DEG_W-1:0]               row_edges_q,
  input logic [   FB_ROWS-1:0][ FB_KINDS-1:0][FB_MARKS-1:0] row_done_q,
  input logic [   FB_ROWS-1:0][FB_SLOT_W-1:0]               row_base_q,
  input logic [  FB_ROW_W-1:0]                              row_head_q,

  input logic                             sel_valid_q,
  input logic           [   FB_ROW_W-1:0] sel_row_q,
  input spb_fb_msg_id_t                   sel_a_q,
  input spb_fb_msg_id_t                   sel_b_q,
  input logic           [  FB_SLOT_W-1:0] sel_a_slot,
  input logic           [  FB_SLOT_W-1:0] sel_b_slot,
  input logic                             out_read,
  input logic                             out_read_high_q,
  input logic           [  FB_SLOT_W-1:0] out_slot,
  input logic                             wb_valid_q,
  input logic           [  FB_SLOT_W-1:0] wb_slot_q,
  input logic                             op_valid_q,
  input logic           [FB_ENGINE_W-1:0] op_engine_q,
  input logic           [ FB_ENGINES-1:0] engine_in_ready,

  input logic        wb_take,
  input spb_fb_key_t wb_key,
  input logic        retire
);

  localparam int DEPTH = 64;

  // ---------------------------------------------------------------------------
  // Message invariants
  // ---------------------------------------------------------------------------
  function automatic logic valid_msg(input spb_msg_t msg, input int nm);
    for (int k = 1; k < NM_MAX; k++) begin
      if (k < nm && msg.entry[k].cost < msg.entry[k-1].cost) begin
        return 1'b0;
      end
    end
    for (int i = 0; i < NM_MAX; i++) begin
      for (int j = i + 1; j < NM_MAX; j++) begin
        if (j < nm && msg.entry[i].sym == msg.entry[j].sym) begin
          return 1'b0;
        end
      end
    end
    return msg.comp >= msg.entry[nm-1].cost;
  endfunction

  // Settings of the edges in flight, one per edge in arrival order
  spb_engine_cfg_t  cfg_queue [DEPTH];
  logic [5:0]       queue_write_q;
  logic [5:0]       queue_read_q;
  logic             out_take;
  logic             out_ok;

  assign out_take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      if (in_take) begin
        cfg_queue[queue_write_q] <= in_cfg;
        queue_write_q            <= queue_write_q + 6'd1;
      end
      if (out_take) begin
        queue_read_q <= queue_read_q + 6'd1;
      end
    end
  end

  assign out_ok = valid_msg(out_msg, int'(cfg_queue[queue_read_q].nm));

  // ---------------------------------------------------------------------------
  // Operands and results of the steps
  // ---------------------------------------------------------------------------
  logic operands_done;
  logic result_fresh;

  assign operands_done = row_active_q[sel_row_q] && !row_open_q[sel_row_q]
                         && ((sel_a_q.kind == FB_U) || row_done_q[sel_row_q][sel_a_q.kind][sel_a_q.index])
                         && ((sel_b_q.kind == FB_U) || row_done_q[sel_row_q][sel_b_q.kind][sel_b_q.index]);
  assign result_fresh  = row_active_q[wb_key.row] && !row_open_q[wb_key.row]
                         && (wb_key.id.kind != FB_U)
                         && !row_done_q[wb_key.row][wb_key.id.kind][wb_key.id.index];

  // ---------------------------------------------------------------------------
  // Store slots in use
  // ---------------------------------------------------------------------------
  logic [FB_SLOTS-1:0] slot_used_q;
  logic [FB_SLOTS-1:0] slot_taken;
  logic [FB_SLOTS-1:0] slot_freed;

  always_comb begin
    slot_taken = '0;
    slot_freed = '0;
    if (in_take) begin
      slot_taken[in_slot] = 1'b1;
    end
    if (retire) begin
      for (int k = 0; k < ROW_DEG_MAX; k++) begin
        if (k < int'(row_edges_q[row_head_q])) begin
          slot_freed[FB_SLOT_W'(row_base_q[row_head_q]+FB_SLOT_W'(k))] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else begin
      slot_used_q <= (slot_used_q & ~slot_freed) | slot_taken;
    end
  end

  a_slot_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> !slot_used_q[in_slot])
  else $error("fb store slot %0d taken while in use", in_slot);

  a_slot_freed_used :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> (slot_freed & ~slot_used_q) == '0)
  else $error("fb store slot given back while free");

  a_slot_operand_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid_q |-> slot_used_q[sel_a_slot] && slot_used_q[sel_b_slot])
  else $error("fb step reads a free store slot");

  a_slot_output_used :
  assert property (@(posedge clk) disable iff (!rst_n) out_read || out_read_high_q |-> slot_used_q[out_slot])
  else $error("fb output reads a free store slot");

  a_slot_result_used :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_q |-> slot_used_q[wb_slot_q])
  else $error("fb result written to a free store slot");

  // ---------------------------------------------------------------------------
  // Handshakes and rows
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_msg
  ) && $stable(
      in_cfg
  ) && $stable(
      in_tag
  ))
  else $error("fb input changed while stalled");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_msg
  ) && $stable(
      out_tag
  ))
  else $error("fb output changed while stalled");

  a_in_msg :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> valid_msg(
      in_msg, int'(in_cfg.nm)
  ) && (in_msg.entry[0].cost == '0))
  else $error("fb input is not a valid message with entry 0 at cost 0");

  a_out_msg :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_ok)
  else $error("fb output is not a valid message");

  a_row_pos :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> in_tag.pos == in_index)
  else $error("fb edge position out of order");

  a_row_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> (in_tag.pos_last ? (int'(in_index) >= 1) : (int'(in_index) < ROW_DEG_MAX - 1)))
  else $error("fb row degree outside 2 to 12");

  a_retire_closed :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> row_active_q[row_head_q] && !row_open_q[row_head_q])
  else $error("fb retires a row that is not complete");

  // ---------------------------------------------------------------------------
  // Issue and write-back
  // ---------------------------------------------------------------------------
  a_operands_done :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid_q |-> operands_done)
  else $error("fb step reads an operand that is not written yet");

  a_issue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_q |-> engine_in_ready[op_engine_q])
  else $error("fb step not taken by engine %0d when its operands arrive", op_engine_q);

  a_result_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> result_fresh)
  else $error("fb result written twice or to a row not in flight");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
