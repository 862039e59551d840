// =============================================================================
// spb_fb_rows_checker.sv : FB row record checks
// =============================================================================

module spb_fb_rows_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                           in_take,
  input spb_engine_cfg_t                in_cfg,
  input logic                           in_new_row,
  input logic            [FB_ROW_W-1:0] open_row_q,
  input spb_engine_cfg_t [ FB_ROWS-1:0] row_cfg_q,
  input logic            [  FB_ROW_W:0] row_count_q,
  input logic            [ FB_SLOT_W:0] slot_count_q
);

  a_row_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && !in_new_row |-> in_cfg == row_cfg_q[open_row_q])
  else $error("fb settings change within a row");

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(row_count_q) <= FB_ROWS)
  else $error("fb row records overflow");

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slot_count_q) <= FB_SLOTS)
  else $error("fb store slots overflow");

  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(slot_count_q) == FB_SLOTS);

  c_rows_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(row_count_q) == FB_ROWS);

endmodule
