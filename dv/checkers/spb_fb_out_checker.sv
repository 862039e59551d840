// =============================================================================
// spb_fb_out_checker.sv : FB output queue and tag queue checks
// =============================================================================

module spb_fb_out_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                         in_take,
  input logic                         out_read,
  input logic                         out_valid,
  input logic                         out_ready,
  input logic                         read_pending_q,
  input logic [                  1:0] queue_count_q,
  input logic                         head_valid_q,
  input logic                         next_valid_q,
  input logic                         shift,
  input logic [$clog2(FB_TAGS+1)-1:0] tag_count_q
);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count_q) == int'(head_valid_q) + int'(next_valid_q))
  else $error("fb output queue count disagrees with its entries");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> head_valid_q)
  else $error("fb output queue holds a second entry without a head");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q && next_valid_q |-> shift)
  else $error("fb output read data finds the queue full");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> int'(tag_count_q) < FB_TAGS)
  else $error("fb tag queue overflow");

  a_tag_present :
  assert property (@(posedge clk) disable iff (!rst_n) out_read |-> tag_count_q != '0)
  else $error("fb tag queue underflow");

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid_q && next_valid_q);

  c_read_on_take :
  cover property (@(posedge clk) disable iff (!rst_n) out_read && next_valid_q && out_valid && out_ready);

endmodule
