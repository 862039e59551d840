// =============================================================================
// spb_fb_store_checker.sv : FB message store port checks
// =============================================================================

// The banks leave a read of the address written in the same cycle undefined,
// so no bank may ever see one.
module spb_fb_store_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                         in_write,
  input logic                         wb_write,
  input spb_fb_kind_e                 wb_bank,
  input logic                         out_read,
  input logic                         out_from_input,
  input logic                         out_port_busy,
  input logic                         ua_read,
  input logic                         ub_read,
  input logic                         f_read,
  input logic                         b_read,
  input logic         [FB_ADDR_W-1:0] ua_read_addr,
  input logic         [FB_ADDR_W-1:0] ub_read_addr,
  input logic         [FB_ADDR_W-1:0] f_read_addr,
  input logic         [FB_ADDR_W-1:0] b_read_addr,
  input logic         [FB_ADDR_W-1:0] v_read_addr,
  input logic         [FB_ADDR_W-1:0] in_addr,
  input logic         [FB_ADDR_W-1:0] wb_addr
);

  a_input_a_collision :
  assert property (@(posedge clk) disable iff (!rst_n) in_write && ua_read |-> in_addr != ua_read_addr)
  else $error("fb store reads U (A copy) at the address written");

  a_input_b_collision :
  assert property (@(posedge clk) disable iff (!rst_n) in_write && ub_read |-> in_addr != ub_read_addr)
  else $error("fb store reads U (B copy) at the address written");

  a_forward_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_write && (wb_bank == FB_F) && f_read |-> wb_addr != f_read_addr)
  else $error("fb store reads F at the address written");

  a_backward_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_write && (wb_bank == FB_B) && b_read |-> wb_addr != b_read_addr)
  else $error("fb store reads B at the address written");

  a_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_write && (wb_bank == FB_V) && out_read && !out_from_input |-> wb_addr != v_read_addr)
  else $error("fb store reads V at the address written");

  a_result_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wb_write |-> wb_bank != FB_U)
  else $error("fb result written to the input banks");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) out_read && out_from_input |-> !out_port_busy)
  else $error("fb output and B operand read the U copy in one cycle");

  c_port_shared :
  cover property (@(posedge clk) disable iff (!rst_n) out_read && out_from_input);

endmodule
