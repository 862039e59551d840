// =============================================================================
// spb_burst_buf_checker.sv : assertions of the burst buffer
// =============================================================================

module spb_burst_buf_checker
  import spb_pkg::*;
#(
  parameter int DEPTH = 128,
  parameter int PTR_W = 8
) (
  input logic               clk,
  input logic               rst_n,
  input logic               wr_valid,
  input logic               wr_ready,
  input logic               wr_close,
  input logic               wr_drop,
  input logic               rd_valid,
  input logic               rd_ready,
  input logic [AXIS_DW-1:0] rd_data,
  input logic [  PTR_W-1:0] wr_ptr_q,
  input logic [  PTR_W-1:0] commit_ptr_q,
  input logic [  PTR_W-1:0] rd_ptr_q,
  input logic [        1:0] rbuf_count_q,
  input logic               rd_inflight_q,
  input logic               rd_issue
);

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] committed;

  assign used      = wr_ptr_q - rd_ptr_q;
  assign committed = commit_ptr_q - rd_ptr_q;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_no_overflow:
  assert property (@(posedge clk) disable iff (!rst_n) used <= PTR_W'(DEPTH));

  a_commit_inside :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= used);

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> committed != '0);

  a_read_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_count_q + {1'b0, rd_inflight_q} <= 2'd2);

  // ---------------------------------------------------------------------------
  // Commands and handshake
  // ---------------------------------------------------------------------------
  a_close_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_close && wr_drop));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid && $stable(rd_data));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The front end offers a beat only while wr_ready is high, so a full
  // buffer shows as wr_ready low and never as a refused beat.
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) !wr_ready);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) wr_drop);

  c_rd_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready);

endmodule
