// =============================================================================
// spb_frame_table_checker.sv : assertions of the frame table
// =============================================================================

module spb_frame_table_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          job_fire,
  input logic                                          job_frame,
  input logic         [      FRAME_W-1:0]              free_frame,
  input frame_state_e [   NUM_FRAMES-1:0]              state_q,
  input logic         [   NUM_FRAMES-1:0]              mapped_q,
  input logic         [   NUM_FRAMES-1:0]              aborted_q,
  input logic                                          page_free_valid,
  input logic         [      FRAME_W-1:0]              page_free_frame,
  input logic                                          c2v_busy,
  input logic         [      FRAME_W-1:0]              c2v_frame,
  input logic                                          map_valid,
  input logic         [      FRAME_W-1:0]              map_frame,
  input logic         [   MSG_PAGE_W-1:0]              map_page,
  input logic                                          ready_valid,
  input logic         [NUM_DEC_SLOTS-1:0]              slot_busy,
  input logic         [NUM_DEC_SLOTS-1:0]              slot_mapped,
  input logic         [NUM_DEC_SLOTS-1:0]              slot_abort,
  input logic         [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic         [NUM_DEC_SLOTS-1:0]              slot_done,
  input logic         [NUM_DEC_SLOTS-1:0]              slot_done_old,
  input logic         [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame
);

  // An aborted frame in a slot stops issuing, lets its layers in flight retire
  // and leaves the slot, mapped or not. The largest layer takes at most 700
  // cycles from issue to retirement in the decoder core tests.
  localparam int ABORT_LEAVE_MAX = 2048;
  localparam int LEAVE_W = $clog2(ABORT_LEAVE_MAX + 2);

  logic [NUM_FRAMES-1:0] decoding;
  logic [NUM_FRAMES-1:0] finished;

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      decoding[f] = (state_q[f] == FRAME_DECODE);
      finished[f] = (state_q[f] == FRAME_DONE);
    end
  end

  // ---------------------------------------------------------------------------
  // Aborted frames leave their slots
  // ---------------------------------------------------------------------------
  logic [NUM_FRAMES-1:0][LEAVE_W-1:0] leave_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_wait_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (decoding[f] && aborted_q[f]) begin
          if (int'(leave_wait_q[f]) <= ABORT_LEAVE_MAX) begin
            leave_wait_q[f] <= leave_wait_q[f] + 1'b1;
          end
        end else begin
          leave_wait_q[f] <= '0;
        end
      end
    end
  end

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    a_abort_leave :
    assert property (@(posedge clk) disable iff (!rst_n) int'(leave_wait_q[f]) <= ABORT_LEAVE_MAX)
    else $error("frame %0d, aborted, still holds its slot after %0d cycles", f, ABORT_LEAVE_MAX);

    // A frame in a slot is mapped or its C2V group is being served
    a_slot_mapping :
    assert property (@(posedge clk) disable iff (!rst_n)
      decoding[f] && !mapped_q[f] |-> c2v_busy && c2v_frame == FRAME_W'(f))
    else $error("frame %0d holds a slot unmapped while its C2V group is not served", f);
  end

  // Every frame that takes a slot is mapped or ends aborted
  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_slot
    a_leave_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) slot_done[s] |-> mapped_q[slot_frame[s]] || aborted_q[slot_frame[s]])
    else $error("frame %0d leaves slot %0d unmapped and not aborted", slot_frame[s], s);

    a_leave_old_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) slot_done_old[s] |-> mapped_q[slot_old_frame[s]] || aborted_q[slot_old_frame[s]])
    else $error("frame %0d leaves slot %0d unmapped and not aborted", slot_old_frame[s], s);

    c_slot_unmapped :
    cover property (@(posedge clk) disable iff (!rst_n) slot_busy[s] && !slot_mapped[s]);

    c_abort_unmapped :
    cover property (@(posedge clk) disable iff (!rst_n) slot_busy[s] && slot_abort[s] && !slot_mapped[s]);
  end

  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == '1 && ready_valid);

  // ---------------------------------------------------------------------------
  // Page owners
  // ---------------------------------------------------------------------------
  // A page belongs to the frame of its table write until that frame's pages
  // are sent back. Pages go back only from a finished frame.
  logic [MSG_PAGES-1:0]              held_q;
  logic [MSG_PAGES-1:0][FRAME_W-1:0] holder_q;
  logic [NUM_FRAMES-1:0]             holds;

  always_comb begin
    holds = '0;
    for (int p = 0; p < MSG_PAGES; p++) begin
      if (held_q[p]) begin
        holds[holder_q[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      holder_q <= '0;
    end else begin
      for (int p = 0; p < MSG_PAGES; p++) begin
        if (page_free_valid && held_q[p] && holder_q[p] == page_free_frame) begin
          held_q[p] <= 1'b0;
        end
      end
      if (map_valid) begin
        held_q[map_page]   <= 1'b1;
        holder_q[map_page] <= map_frame;
      end
    end
  end

  a_page_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) map_valid |-> !held_q[map_page])
  else $error("page %0d given to frame %0d while frame %0d holds it", map_page, map_frame, holder_q[map_page]);

  a_return_finished :
  assert property (@(posedge clk) disable iff (!rst_n) page_free_valid |-> finished[page_free_frame])
  else $error("frame %0d sends its pages back before it is finished", page_free_frame);

  a_reuse_no_pages :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire && job_frame |-> !holds[free_frame])
  else $error("frame %0d starts a new job while it holds pages", free_frame);

  // ---------------------------------------------------------------------------
  // Mapped marks
  // ---------------------------------------------------------------------------
  // A reused identifier starts unmapped
  a_mapped_clear :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire && job_frame |=> !mapped_q[$past(free_frame)]);

endmodule
