// =============================================================================
// spb_frame_table_checker.sv : assertions of the frame table
// =============================================================================

module spb_frame_table_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  job_fire,
  input logic                                  job_frame,
  input logic [      FRAME_W-1:0]              free_frame,
  input logic [   NUM_FRAMES-1:0]              page_pend_q,
  input logic [   NUM_FRAMES-1:0]              mapped_q,
  input logic [   NUM_FRAMES-1:0]              aborted_q,
  input logic                                  page_free_valid,
  input logic [      FRAME_W-1:0]              page_free_frame,
  input logic                                  c2v_busy,
  input logic [      FRAME_W-1:0]              c2v_frame,
  input logic                                  c2v_drop,
  input logic [NUM_DEC_SLOTS-1:0]              slot_busy,
  input logic [NUM_DEC_SLOTS-1:0]              slot_mapped,
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame
);

  // ---------------------------------------------------------------------------
  // Page return
  // ---------------------------------------------------------------------------
  a_free_pending :
  assert property (@(posedge clk) disable iff (!rst_n) page_free_valid |-> page_pend_q[page_free_frame]);

  a_free_not_served :
  assert property (@(posedge clk) disable iff (!rst_n) page_free_valid && c2v_busy |-> page_free_frame != c2v_frame);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) c2v_drop |-> page_pend_q[c2v_frame] || aborted_q[c2v_frame]);

  // ---------------------------------------------------------------------------
  // Mapped marks
  // ---------------------------------------------------------------------------
  // A reused identifier starts unmapped
  a_mapped_clear :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire && job_frame |=> !mapped_q[$past(free_frame)]);

  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_slot
    a_mapped_slot :
    assert property (@(posedge clk) disable iff (!rst_n) slot_mapped[s] |-> slot_busy[s] && mapped_q[slot_frame[s]]);

    c_slot_unmapped :
    cover property (@(posedge clk) disable iff (!rst_n) slot_busy[s] && !slot_mapped[s]);
  end

endmodule
