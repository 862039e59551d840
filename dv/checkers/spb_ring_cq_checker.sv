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
  input logic     [NUM_RINGS-1:0][       AXI_AW-5:0]              cq_line,
  input logic     [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]              cq_mask,
  input logic     [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]              cq_head,
  input logic     [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]              cq_tail,
  input logic     [NUM_RINGS-1:0]                                 cq_moved,
  input logic     [   AXI_AW-1:0]                                 rec_cmd_addr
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
  // Completion ring room
  // ---------------------------------------------------------------------------
  // A record goes to the index before CQ_HEAD only as the rewrite of an index
  // written since the last base or size write and not yet passed by CQ_TAIL.
  // The index comes from the command address, checked against CQ_HEAD as it
  // was at the issue. written_q marks those indices per ring.
  localparam int INDICES = 1 << RING_LOG2_MAX;

  typedef logic [RING_LOG2_MAX-1:0] index_t;

  logic [NUM_RINGS-1:0][INDICES-1:0] written_q;
  logic                              check_q;
  logic [   RING_W-1:0]              issue_ring_q;
  index_t                            issue_head_q;
  index_t                            issue_mask_q;
  index_t                            issue_index;
  logic                              issue_full;

  always_ff @(posedge clk) begin
    if (rec_start) begin
      issue_ring_q <= rec_pick;
      issue_head_q <= cq_head[rec_pick] & cq_mask[rec_pick];
      issue_mask_q <= cq_mask[rec_pick];
    end
  end

  assign issue_index = index_t'(rec_cmd_addr[AXI_AW-1:4] - cq_line[issue_ring_q]) & issue_mask_q;
  assign issue_full  = ((issue_index + index_t'(1)) & issue_mask_q) == issue_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      check_q   <= 1'b0;
    end else begin
      check_q <= rec_start;
      if (rec_written) begin
        written_q[rec_ring][cq_tail[rec_ring]] <= 1'b0;
      end
      if (check_q) begin
        written_q[issue_ring_q][issue_index] <= 1'b1;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (cq_moved[r]) begin
          written_q[r] <= '0;
        end
      end
    end
  end

  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_q && issue_full |-> written_q[issue_ring_q][issue_index]);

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
  cover property (@(posedge clk) disable iff (!rst_n) check_q && issue_full && written_q[issue_ring_q][issue_index]);

endmodule
