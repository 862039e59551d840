// =============================================================================
// spb_ring_cq_checker.sv : completion queue assertions, exactly once per ring
// =============================================================================

module spb_ring_cq_checker
  import spb_pkg::*;
#(
  parameter int QW      = 4,
  parameter int ENTRY_W = 57
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic                                                     acc_push,
  input logic     [   RING_W-1:0]                                 acc_ring,
  input logic                                                     cpl_valid,
  input spb_cpl_t                                                 cpl,
  input logic                                                     pop,
  input logic     [   RING_W-1:0]                                 pop_ring,
  input logic     [NUM_RINGS-1:0][           QW-1:0]              head_q,
  input logic     [NUM_RINGS-1:0][           QW-1:0]              fill_q,
  input logic     [NUM_RINGS-1:0][             QW:0]              count_q,
  input logic     [NUM_RINGS-1:0][      (1<<QW)-1:0]              filled_q,
  input logic     [NUM_RINGS-1:0][      (1<<QW)-1:0][ENTRY_W-1:0] entry_q,
  input logic     [    SEQ_W-1:0]                                 record_seq,
  input logic                                                     rec_done,
  input logic                                                     rec_written,
  input logic     [NUM_RINGS-1:0]                                 cq_stopped,
  input logic     [   RING_W-1:0]                                 rec_ring,
  input logic                                                     rec_start,
  input logic     [   RING_W-1:0]                                 rec_pick,
  input logic     [NUM_RINGS-1:0][              2:0]              flight_q,
  input logic     [NUM_RINGS-1:0][              2:0]              tried_q,
  input logic     [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]              cq_tail_q,
  input logic     [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]              cq_mask,
  input logic                                                     rewrite_full
);

  localparam int DEPTH = 1 << QW;

  // Tag and sequence number lead every queue entry
  logic [NUM_RINGS-1:0][DEPTH-1:0][SEQ_W-1:0] entry_seq;
  logic [NUM_RINGS-1:0][DEPTH-1:0][TAG_W-1:0] entry_tag;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int i = 0; i < DEPTH; i++) begin
        entry_tag[r][i] = entry_q[r][i][ENTRY_W-1 -: TAG_W];
        entry_seq[r][i] = entry_q[r][i][ENTRY_W-TAG_W-1 -: SEQ_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    a_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_q[r]) <= DEPTH);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      acc_push && acc_ring == RING_W'(r) |-> int'(count_q[r]) < DEPTH
                                              || (pop && pop_ring == RING_W'(r)));
  end

  // ---------------------------------------------------------------------------
  // Completions in order, each filling the oldest open entry of its ring
  // ---------------------------------------------------------------------------
  a_cpl_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> !filled_q[cpl.ring][fill_q[cpl.ring]]
                  && count_q[cpl.ring] != '0);

  a_cpl_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> entry_seq[cpl.ring][fill_q[cpl.ring]] == cpl.seq
                  && entry_tag[cpl.ring][fill_q[cpl.ring]] == cpl.tag);

  // ---------------------------------------------------------------------------
  // Records: the head entry, filled, once, never on a stopped ring
  // ---------------------------------------------------------------------------
  a_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> count_q[pop_ring] != '0 && filled_q[pop_ring][head_q[pop_ring]]);

  // Records in write order, each taken in the cycle after its issue
  logic [SEQ_W-1:0] issued_q [$];
  logic             loaded_q;
  logic [SEQ_W-1:0] written_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q.delete();
      loaded_q = 1'b0;
    end else begin
      if (rec_done && issued_q.size() != 0) begin
        void'(issued_q.pop_front());
      end
      if (loaded_q) begin
        issued_q.push_back(record_seq);
      end
      loaded_q = rec_start;
    end
  end

  assign written_seq = issued_q.size() != 0 ? issued_q[0] : '0;

  a_pop_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_written |-> issued_q.size() != 0 && written_seq == entry_seq[rec_ring][head_q[rec_ring]]);

  a_start_running :
  assert property (@(posedge clk) disable iff (!rst_n) rec_start |-> !cq_stopped[rec_pick]);

  // ---------------------------------------------------------------------------
  // Rewrites after a failed write, tail in range
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_tried
    a_tried_bound :
    assert property (@(posedge clk) disable iff (!rst_n) flight_q[r] <= tried_q[r] && int'(tried_q[r]) <= 4);

    a_tail_reduced :
    assert property (@(posedge clk) disable iff (!rst_n) $stable(cq_mask[r]) |-> (cq_tail_q[r] & ~cq_mask[r]) == '0);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic any_full;

  always_comb begin
    any_full = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (int'(count_q[r]) == DEPTH) any_full = 1'b1;
    end
  end

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) any_full);

  c_ring_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) |cq_stopped);

  c_rewrite_full :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite_full);

endmodule
