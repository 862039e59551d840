// =============================================================================
// spb_prof_scan_checker.sv : assertions of the validation scan
// =============================================================================

module spb_prof_scan_checker
  import spb_pkg::*;
#(
  parameter int COL_AW  = 10,
  parameter int PIVOT_W = 9
) (
  input logic               clk,
  input logic               rst_n,
  input logic               edge_valid,
  input logic               sweep_active,
  input logic               fill_active,
  input logic               rec_rd_req,
  input logic [ COL_AW-1:0] rec_rd_addr,
  input logic               rec_wr_req,
  input logic [ COL_AW-1:0] rec_wr_addr,
  input logic               pivot_rd_req,
  input logic [PIVOT_W-1:0] pivot_rd_addr,
  input logic               pivot_wr_req,
  input logic [PIVOT_W-1:0] pivot_wr_addr,
  input logic               forward_near,
  input logic               forward_far
);

  // ---------------------------------------------------------------------------
  // RAM accesses
  // ---------------------------------------------------------------------------
  a_record_collision :
  assert property (@(posedge clk) disable iff (!rst_n) rec_rd_req && rec_wr_req |-> rec_rd_addr != rec_wr_addr)
  else $error("column record %0d read and written in one cycle", rec_rd_addr);

  a_pivot_collision :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_rd_req && pivot_wr_req |-> pivot_rd_addr != pivot_wr_addr)
  else $error("pivot mark %0d read and written in one cycle", pivot_rd_addr);

  a_record_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!rec_rd_req || rec_rd_addr < COL_AW'(unsigned'(N_MAX))) && (!rec_wr_req || rec_wr_addr < COL_AW'(unsigned'(N_MAX))))
  else $error("column record address beyond N_MAX");

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Edges arrive only after the clear sweep and never during the weight fill,
  // which share the record RAM with them.
  a_edges_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) edge_valid |-> !sweep_active)
  else $error("edge during the clear sweep");

  a_edges_outside_fill :
  assert property (@(posedge clk) disable iff (!rst_n) edge_valid |-> !fill_active)
  else $error("edge during the weight fill");

  a_fill_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) fill_active |-> !sweep_active)
  else $error("weight fill during the clear sweep");

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  c_forward_near :
  cover property (@(posedge clk) disable iff (!rst_n) forward_near);

  c_forward_far :
  cover property (@(posedge clk) disable iff (!rst_n) forward_far);

endmodule
