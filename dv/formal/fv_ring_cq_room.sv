// =============================================================================
// fv_ring_cq_room.sv : completion ring room against CQ_HEAD
// =============================================================================

// marked counts the indices from CQ_TAIL written since the last base or size
// write. A record goes to the index before CQ_HEAD only as the rewrite of a
// marked index, and a record beyond the marked ones takes the next index.
//
// A base or size write is taken only while the ring is stopped, and the new
// size shows in the next cycle. Sizes run from 4 to 4096 entries, so the
// four writes in flight never wrap an index back onto CQ_TAIL.
module fv_ring_cq_room
  import spb_pkg::*;
#(
  parameter int RECS   = 4,
  parameter int MARK_W = $clog2(RECS) + 1
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_mask,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_head,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_tail,
  input logic [NUM_RINGS-1:0]                    cq_stopped,
  input logic [NUM_RINGS-1:0]                    cq_moved,
  input logic                                    issue,
  input logic [RING_W-1:0]                       pick,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] next_idx,
  input logic                                    rec_written,
  input logic [RING_W-1:0]                       rec_ring,
  input logic [NUM_RINGS-1:0]                    moved_q,
  input logic [NUM_RINGS-1:0][MARK_W-1:0]        tried_q,
  input logic [NUM_RINGS-1:0][MARK_W-1:0]        flight_q,
  input logic [NUM_RINGS-1:0][MARK_W-1:0]        drop_q,
  input logic [NUM_RINGS-1:0]                    drain_q,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] issue_idx_q
);

  typedef logic [RING_LOG2_MAX-1:0] index_t;
  typedef logic [MARK_W-1:0] mark_t;

  // ---------------------------------------------------------------------------
  // Register rules
  // ---------------------------------------------------------------------------
  logic   [NUM_RINGS-1:0] moved_before_q;
  index_t [NUM_RINGS-1:0] mask_before_q;
  logic   [NUM_RINGS-1:0] size_rules;

  always_ff @(posedge clk) begin
    moved_before_q <= cq_moved;
    mask_before_q  <= cq_mask;
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      size_rules[r] = (cq_mask[r] & (cq_mask[r] + 1'b1)) == '0 && cq_mask[r] >= index_t'(3)
                   && (!cq_moved[r] || cq_stopped[r])
                   && (!rst_n || cq_mask[r] == mask_before_q[r] || moved_before_q[r]);
    end
  end

  m_size_rules: assume property (@(posedge clk) &size_rules);

  // ---------------------------------------------------------------------------
  // Marked indices
  // ---------------------------------------------------------------------------
  mark_t  [NUM_RINGS-1:0] marked_q;
  index_t [NUM_RINGS-1:0] distance;
  logic   [NUM_RINGS-1:0] ring_full;
  logic                   room_kept;
  logic                   order_kept;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      distance[r]  = (next_idx[r] - cq_tail[r]) & cq_mask[r];
      ring_full[r] = ((next_idx[r] + 1'b1) & cq_mask[r]) == (cq_head[r] & cq_mask[r]);
    end
    room_kept  = !issue || !ring_full[pick] || distance[pick] < index_t'(marked_q[pick]);
    order_kept = !issue || distance[pick] <= index_t'(marked_q[pick]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic extend;
        logic leave;
        extend = issue && pick == RING_W'(unsigned'(r)) && distance[r] >= index_t'(marked_q[r]);
        leave  = rec_written && rec_ring == RING_W'(unsigned'(r)) && marked_q[r] != '0;
        if (cq_moved[r]) begin
          marked_q[r] <= '0;
        end else begin
          marked_q[r] <= marked_q[r] + mark_t'(extend) - mark_t'(leave);
        end
      end
    end
  end

  fv_cq_room: assert property (@(posedge clk) !rst_n || room_kept);

  fv_cq_order: assert property (@(posedge clk) !rst_n || order_kept);

  // ---------------------------------------------------------------------------
  // Lemma for induction
  // ---------------------------------------------------------------------------
  // The rewrite count of a ring equals its marked indices, or follows the
  // writes in flight at a new base or size while the ring drains them, and
  // the next index is CQ_TAIL plus the writes in flight.
  logic [NUM_RINGS-1:0] ring_marked;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (moved_q[r]) begin
        ring_marked[r] = marked_q[r] == '0 && tried_q[r] == flight_q[r] && drain_q[r] && flight_q[r] != '0;
      end else begin
        ring_marked[r] = marked_q[r] == tried_q[r] && flight_q[r] <= tried_q[r] && int'(tried_q[r]) <= RECS
                      && (flight_q[r] == '0 || drop_q[r] != '0
                          || issue_idx_q[r] == ((cq_tail[r] + index_t'(flight_q[r])) & cq_mask[r]));
      end
    end
  end

  fv_ring_marked: assert property (@(posedge clk) !rst_n || &ring_marked);

  // A rewrite goes to the index before CQ_HEAD
  c_rewrite_full: cover property (@(posedge clk) rst_n && issue && ring_full[pick]);

endmodule

bind spb_ring_cq fv_ring_cq_room #(
  .RECS(REC_DEPTH)
) u_ring_cq_room (
  .clk        (clk),
  .rst_n      (rst_n),
  .cq_mask    (cq_mask),
  .cq_head    (cq_head),
  .cq_tail    (cq_tail),
  .cq_stopped (cq_stopped),
  .cq_moved   (cq_moved),
  .issue      (issue),
  .pick       (pick),
  .next_idx   (next_idx),
  .rec_written(rec_written),
  .rec_ring   (rec_ring),
  .moved_q    (moved_q),
  .tried_q    (tried_q),
  .flight_q   (flight_q),
  .drop_q     (drop_q),
  .drain_q    (drain_q),
  .issue_idx_q(issue_idx_q)
);
