// =============================================================================
// spb_dma_fifo_checker.sv : overflow and underflow of a DMA channel buffer
// =============================================================================

module spb_dma_fifo_checker #(
  parameter int DEPTH = 16,
  parameter int CW    = 5
) (
  input logic          clk,
  input logic          rst_n,
  input logic          push,
  input logic          pop,
  input logic [CW-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> int'(count) < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);

endmodule
