// =============================================================================
// spb_page_use_checker.sv : message accesses against page ownership
// =============================================================================

module spb_page_use_checker
  import spb_pkg::*;
#(
  parameter int NUM_REQ = 17
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [  NUM_REQ-1:0]                 in_push,
  input logic [  NUM_REQ-1:0][  MSG_VA_W-1:0] in_addr,
  input logic [  NUM_REQ-1:0][MSG_PAGE_W-1:0] in_page,
  input logic [MSG_PAGES-1:0]                 free_map_q,
  input logic [MSG_PAGES-1:0][   FRAME_W-1:0] owner_q
);

  // Every translated access hits a page that its frame holds
  for (genvar q = 0; q < NUM_REQ; q++) begin : g_req
    a_page_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_push[q] |-> !free_map_q[in_page[q]] && owner_q[in_page[q]] == in_addr[q][MSG_VA_W-1:MSG_AW]);
  end

endmodule
