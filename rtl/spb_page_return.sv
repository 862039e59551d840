// =============================================================================
// spb_page_return.sv : page return of finished frames
// =============================================================================

module spb_page_return
  import spb_pkg::*;
#(
  parameter int FRAMES     = NUM_FRAMES,
  parameter int FRAME_BITS = $clog2(FRAMES)
) (
  input logic clk,
  input logic rst_n,

  // Frames that end in this cycle
  input logic [FRAMES-1:0] end_frames,

  // C2V group in service
  input logic                  c2v_busy,
  input logic [FRAME_BITS-1:0] c2v_frame,

  // Frames still to return their pages
  output logic [FRAMES-1:0] pend,

  // Release to the allocator
  output logic                  free_valid,
  output logic [FRAME_BITS-1:0] free_frame
);

  logic [FRAMES-1:0] pend_q;
  logic [FRAMES-1:0] c2v_service;
  logic [FRAMES-1:0] ready;
  logic [FRAMES-1:0] pick;

  // Pages go back one frame per cycle, lowest frame first. No frame's pages
  // go back while the allocator still takes pages for it, because a page
  // taken in the cycle of the owner compare would never return.
  always_comb begin
    c2v_service = '0;
    if (c2v_busy) begin
      c2v_service[c2v_frame] = 1'b1;
    end
    ready      = pend_q & ~c2v_service;
    pick       = ready & (~ready + 1'b1);
    free_frame = '0;
    for (int f = 0; f < FRAMES; f++) begin
      if (pick[f]) begin
        free_frame = free_frame | FRAME_BITS'(unsigned'(f));
      end
    end
  end

  assign free_valid = (pick != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= (pend_q & ~pick) | end_frames;
    end
  end

  assign pend = pend_q;

endmodule
