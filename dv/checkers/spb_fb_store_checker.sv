// =============================================================================
// spb_fb_store_checker.sv : FB message store port checks
// =============================================================================

// The banks leave a read of the address written in the same cycle undefined,
// so no bank may ever see one. A bank has one write port, so an input and a
// result never write the same bank in one cycle.
module spb_fb_store_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                         in_write,
  input logic                         in_high,
  input logic                         wb_write,
  input logic                         wb_a,
  input logic                         wb_b,
  input logic                         wb_wide,
  input logic                         wb_high,
  input spb_fb_kind_e                 wb_bank,
  input logic                         out_read,
  input logic                         out_read_high,
  input logic                         out_from_input,
  input logic                         out_port_busy,
  input logic                         out_input_read,
  input logic                         b0_op_read,
  input logic                         b1_op_read,
  input logic                         a0_read,
  input logic                         a1_read,
  input logic                         b0_read,
  input logic                         b1_read,
  input logic                         v_read,
  input logic                         a0_write,
  input logic                         a1_write,
  input logic                         b0_write,
  input logic                         b1_write,
  input logic         [FB_ADDR_W-1:0] a0_read_addr,
  input logic         [FB_ADDR_W-1:0] a1_read_addr,
  input logic         [FB_ADDR_W-1:0] b0_read_addr,
  input logic         [FB_ADDR_W-1:0] b1_read_addr,
  input logic         [FB_ADDR_W-1:0] v_read_addr,
  input logic         [FB_ADDR_W-1:0] pair0_write_addr,
  input logic         [FB_ADDR_W-1:0] pair1_write_addr,
  input logic         [FB_ADDR_W-1:0] wb_low_addr,
  input logic         [FB_ADDR_W-1:0] wb_high_addr
);

  logic [FB_ADDR_W-1:0] v_write_addr;

  assign v_write_addr = wb_high ? wb_high_addr : wb_low_addr;

  // ---------------------------------------------------------------------------
  // Collisions
  // ---------------------------------------------------------------------------
  a_a0_collision :
  assert property (@(posedge clk) disable iff (!rst_n) a0_write && a0_read |-> pair0_write_addr != a0_read_addr)
  else $error("fb store reads bank A0 at the address written");

  a_a1_collision :
  assert property (@(posedge clk) disable iff (!rst_n) a1_write && a1_read |-> pair1_write_addr != a1_read_addr)
  else $error("fb store reads bank A1 at the address written");

  a_b0_collision :
  assert property (@(posedge clk) disable iff (!rst_n) b0_write && b0_read |-> pair0_write_addr != b0_read_addr)
  else $error("fb store reads bank B0 at the address written");

  a_b1_collision :
  assert property (@(posedge clk) disable iff (!rst_n) b1_write && b1_read |-> pair1_write_addr != b1_read_addr)
  else $error("fb store reads bank B1 at the address written");

  a_result_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_write && (wb_bank == FB_V) && v_read |-> v_write_addr != v_read_addr)
  else $error("fb store reads V at the address written");

  // ---------------------------------------------------------------------------
  // Port sharing
  // ---------------------------------------------------------------------------
  a_result_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wb_write |-> wb_bank != FB_U)
  else $error("fb result written to the input banks");

  a_high_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wb_write && wb_high |-> wb_bank == FB_V && wb_wide)
  else $error("fb result high word written outside the V bank");

  a_pair0_write :
  assert property (@(posedge clk) disable iff (!rst_n) in_write |-> !((wb_a || wb_b) && wb_wide))
  else $error("fb input and result both write bank 0 of a pair");

  a_pair1_write :
  assert property (@(posedge clk) disable iff (!rst_n) in_high |-> !(wb_a || wb_b))
  else $error("fb input and result both write bank 1 of a pair");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) out_input_read |-> !out_port_busy)
  else $error("fb output and B operand read the B side in one cycle");

  a_output_high :
  assert property (@(posedge clk) disable iff (!rst_n) out_read_high |-> !out_read && !out_from_input)
  else $error("fb output read started while the high word of the previous one is read");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_port_shared :
  cover property (@(posedge clk) disable iff (!rst_n) out_read && out_from_input);

  c_port_shared_wide :
  cover property (@(posedge clk) disable iff (!rst_n) out_input_read && b1_read);

  c_operand_wide :
  cover property (@(posedge clk) disable iff (!rst_n) b0_op_read && b1_op_read);

  c_output_high :
  cover property (@(posedge clk) disable iff (!rst_n) out_read_high);

endmodule
