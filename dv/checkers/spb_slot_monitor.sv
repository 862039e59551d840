// =============================================================================
// spb_slot_monitor.sv : decoding slot monitor for the harness
// =============================================================================

module spb_slot_monitor
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [NUM_DEC_SLOTS-1:0]              slot_busy,
  input logic [NUM_DEC_SLOTS-1:0]              slot_start,
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame
);
  import "DPI-C" function void spb_slot_sample(
    input int busy,
    input int start,
    input int frames
  );

  always @(posedge clk) begin
    if (rst_n) spb_slot_sample(int'(slot_busy), int'(slot_start), int'(slot_frame));
  end
endmodule

bind spb_frame_table spb_slot_monitor u_slot_monitor (
  .clk       (clk),
  .rst_n     (rst_n),
  .slot_busy (slot_busy_q),
  .slot_start(slot_start_q),
  .slot_frame(slot_frame_q)
);
