// =============================================================================
// spb_ring_cq.sv : per-ring completion queues and record writes
// =============================================================================

// Each ring holds an entry from the acceptance of a job to the write of its
// record. Completions arrive in acceptance order across all rings, so the
// next unfilled entry of the named ring is the one completed. Records are
// written in ring order with several writes in flight, and an entry leaves
// its queue with the response of its write. A failed write keeps the record
// at the head until software clears CPL_ERROR.
module spb_ring_cq
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Ring state from the registers
  input  logic [NUM_RINGS-1:0][        AXI_AW-5:0] cq_line,     // CQ base [39:4]
  input  logic [NUM_RINGS-1:0][ RING_LOG2_MAX-1:0] cq_mask,
  input  logic [NUM_RINGS-1:0][ RING_LOG2_MAX-1:0] cq_head,
  input  logic [NUM_RINGS-1:0]                     cq_stopped,
  input  logic [NUM_RINGS-1:0]                     cq_moved,
  output logic [NUM_RINGS-1:0][ RING_LOG2_MAX-1:0] cq_tail,
  output logic [NUM_RINGS-1:0][$clog2(CQ_DEPTH):0] held,

  // Acceptance
  input logic              acc_push,
  input logic [RING_W-1:0] acc_ring,
  input logic [ TAG_W-1:0] acc_tag,
  input logic [ SEQ_W-1:0] acc_seq,

  // Completions
  input logic     cpl_valid,
  input spb_cpl_t cpl,

  // Record writes
  output logic               rec_cmd_valid,
  input  logic               rec_cmd_ready,
  output logic [ AXI_AW-1:0] rec_cmd_addr,
  output logic               rec_valid,
  input  logic               rec_ready,
  output logic [AXIS_DW-1:0] rec_data,
  input  logic               rec_done,
  input  logic               rec_err,
  output logic               rec_written,
  output logic               rec_failed,
  output logic [ RING_W-1:0] rec_ring,

  // Software abort by ring and tag
  input  logic              abort_valid,
  input  logic [RING_W-1:0] abort_ring,
  input  logic [ TAG_W-1:0] abort_tag,
  output logic              abort_hit,
  output logic [ SEQ_W-1:0] abort_seq
);

  localparam int QW = $clog2(CQ_DEPTH);

  typedef logic [QW-1:0] qptr_t;
  typedef logic [$clog2(CQ_DEPTH):0] qcount_t;
  typedef logic [RING_LOG2_MAX-1:0] idx_t;
  typedef logic [RING_W-1:0] ring_t;

  // Entries from the head, modulo the queue size
  function automatic qptr_t from_head(qptr_t at, qptr_t first);
    return at - first;
  endfunction

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SEQ_W-1:0]  seq;
    spb_op_e           op;
    logic [SLOT_W-1:0] slot;
    spb_status_e       status;
    logic [ITER_W-1:0] iters;
    logic [GEN_W-1:0]  gen;
    spb_cause_e        cause;
    logic              harq_erased;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  entry_t  [NUM_RINGS-1:0][CQ_DEPTH-1:0] entry_q;
  logic    [NUM_RINGS-1:0][CQ_DEPTH-1:0] filled_q;
  qptr_t   [NUM_RINGS-1:0]               head_q;
  qptr_t   [NUM_RINGS-1:0]               tail_q;
  qptr_t   [NUM_RINGS-1:0]               fill_q;
  qcount_t [NUM_RINGS-1:0]               count_q;
  logic                                  pop;
  ring_t                                 pop_ring;

  assign held = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      fill_q   <= '0;
      count_q  <= '0;
      filled_q <= '0;
    end else begin
      if (acc_push) begin
        filled_q[acc_ring][tail_q[acc_ring]] <= 1'b0;
      end
      if (cpl_valid) begin
        filled_q[cpl.ring][fill_q[cpl.ring]] <= 1'b1;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (acc_push && acc_ring == ring_t'(unsigned'(r))) begin
          tail_q[r] <= tail_q[r] + qptr_t'(1);
        end
        if (cpl_valid && cpl.ring == ring_t'(unsigned'(r))) begin
          fill_q[r] <= fill_q[r] + qptr_t'(1);
        end
        if (pop && pop_ring == ring_t'(unsigned'(r))) begin
          head_q[r] <= head_q[r] + qptr_t'(1);
        end
        count_q[r] <= count_q[r] + qcount_t'(acc_push && acc_ring == ring_t'(unsigned'(r)))
                                 - qcount_t'(pop && pop_ring == ring_t'(unsigned'(r)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_push) begin
      entry_q[acc_ring][tail_q[acc_ring]].tag    <= acc_tag;
      entry_q[acc_ring][tail_q[acc_ring]].seq    <= acc_seq;
    end
    if (cpl_valid) begin
      entry_q[cpl.ring][fill_q[cpl.ring]].op          <= cpl.op;
      entry_q[cpl.ring][fill_q[cpl.ring]].slot        <= cpl.slot;
      entry_q[cpl.ring][fill_q[cpl.ring]].status      <= cpl.status;
      entry_q[cpl.ring][fill_q[cpl.ring]].iters       <= cpl.iters;
      entry_q[cpl.ring][fill_q[cpl.ring]].gen         <= cpl.gen;
      entry_q[cpl.ring][fill_q[cpl.ring]].cause       <= cpl.cause;
      entry_q[cpl.ring][fill_q[cpl.ring]].harq_erased <= cpl.harq_erased;
    end
  end

  // ---------------------------------------------------------------------------
  // Records in flight
  // ---------------------------------------------------------------------------
  // The records of a ring in flight are the entries from its head on, written
  // at the ring indices from its tail on. Responses return in write order, so
  // a queue of ring numbers names the ring of each response. After a failed
  // write the later responses of its ring are dropped, including that of a
  // record issued in the cycle of the failure, and the ring issues again from
  // its head once they are in. A ring stopped with records in flight also
  // waits for them, so its next record takes its indices from the tail under
  // the ring's current size.
  //
  // A failed write can still have reached memory, with those after it, and
  // software that follows the phase may have moved CQ_HEAD past them. tried
  // counts the indices from the tail written at least once, and their
  // rewrites skip the full check so the ring cannot stall at CQ_HEAD - 1.
  //
  // Until the writes in flight at a new base or size are all in (moved_q),
  // the count follows them, so failed and dropped responses also take it
  // down and it ends at zero. Those writes went to the old base, and no index
  // under the new base or size has been written yet.
  localparam int REC_DEPTH = 4;
  localparam int RW = $clog2(REC_DEPTH);

  typedef logic [RW-1:0] rptr_t;
  typedef logic [RW:0] rcount_t;

  idx_t    [NUM_RINGS-1:0] cq_tail_q;
  logic    [NUM_RINGS-1:0] phase_q;
  rcount_t [NUM_RINGS-1:0] flight_q;
  rcount_t [NUM_RINGS-1:0] drop_q;
  rcount_t [NUM_RINGS-1:0] tried_q;
  logic    [NUM_RINGS-1:0] moved_q;
  logic    [NUM_RINGS-1:0] rewrite;
  logic    [NUM_RINGS-1:0] drain_q;
  qptr_t   [NUM_RINGS-1:0] issue_ptr_q;
  idx_t    [NUM_RINGS-1:0] issue_idx_q;
  logic    [NUM_RINGS-1:0] issue_phase_q;
  qptr_t   [NUM_RINGS-1:0] next_ptr;
  idx_t    [NUM_RINGS-1:0] next_idx;
  logic    [NUM_RINGS-1:0] next_phase;
  logic    [NUM_RINGS-1:0] ready;
  ring_t   [REC_DEPTH-1:0] rsp_ring_q;
  rptr_t                   rsp_wr_q;
  rptr_t                   rsp_rd_q;
  rcount_t                 rsp_count_q;
  ring_t                   rsp_ring;
  logic                    rsp_drop;
  logic                    rsp_room;

  assign rsp_ring = rsp_ring_q[rsp_rd_q];
  assign rsp_drop = drop_q[rsp_ring] != '0;
  assign rsp_room = rsp_count_q != rcount_t'(REC_DEPTH);

  // The tail counts modulo the size in effect. A lower size reaches the tail
  // register a cycle after the mask, so the mask is applied here too.
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      cq_tail[r] = cq_tail_q[r] & cq_mask[r];
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      next_ptr[r]   = flight_q[r] == '0 ? head_q[r] : issue_ptr_q[r];
      next_idx[r]   = flight_q[r] == '0 ? cq_tail[r] : issue_idx_q[r];
      next_phase[r] = flight_q[r] == '0 ? phase_q[r] : issue_phase_q[r];
      rewrite[r]    = flight_q[r] < tried_q[r];
      ready[r] = qcount_t'(flight_q[r]) < count_q[r] && filled_q[r][next_ptr[r]] && !cq_stopped[r]
              && drop_q[r] == '0 && !drain_q[r]
              && (rewrite[r] || ((next_idx[r] + idx_t'(1)) & cq_mask[r]) != (cq_head[r] & cq_mask[r]));
    end
  end

  // ---------------------------------------------------------------------------
  // Record writer, round robin
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    W_IDLE,
    W_CMD,
    W_DATA
  } wr_state_e;

  wr_state_e    wr_state_q;
  ring_t        rr_q;
  ring_t        pick;
  logic         any;
  logic         issue;
  logic         beat_q;
  spb_cpl_rec_t record_q;
  entry_t       head_entry;

  always_comb begin
    ring_t r;
    any  = 1'b0;
    pick = rr_q;
    for (int k = NUM_RINGS - 1; k >= 0; k--) begin
      r = ring_t'(unsigned'((int'(rr_q) + k) % NUM_RINGS));
      if (ready[r]) begin
        any  = 1'b1;
        pick = r;
      end
    end
  end

  assign issue      = wr_state_q == W_IDLE && any && rsp_room;
  assign head_entry = entry_q[pick][next_ptr[pick]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= W_IDLE;
      rr_q       <= '0;
      beat_q     <= 1'b0;
    end else begin
      case (wr_state_q)
        W_IDLE: begin
          if (issue) begin
            wr_state_q <= W_CMD;
            rr_q       <= pick + ring_t'(1);
          end
        end
        W_CMD: begin
          if (rec_cmd_ready) begin
            wr_state_q <= W_DATA;
            beat_q     <= 1'b0;
          end
        end
        W_DATA: begin
          if (rec_ready) begin
            beat_q <= 1'b1;
            if (beat_q) begin
              wr_state_q <= W_IDLE;
            end
          end
        end
        default: begin
          wr_state_q <= W_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      record_q             <= '0;
      record_q.tag         <= head_entry.tag;
      record_q.status      <= head_entry.status;
      record_q.iters       <= head_entry.iters;
      record_q.gen         <= head_entry.gen;
      record_q.cause       <= head_entry.cause;
      record_q.harq_erased <= head_entry.harq_erased;
      record_q.op          <= head_entry.op;
      record_q.slot        <= head_entry.slot;
      record_q.seq         <= head_entry.seq;
      record_q.phase       <= next_phase[pick];
      rec_cmd_addr         <= {cq_line[pick] + (AXI_AW - 4)'(next_idx[pick]), 4'b0000};
    end
  end

  assign rec_cmd_valid = wr_state_q == W_CMD;
  assign rec_valid     = wr_state_q == W_DATA;
  assign rec_data      = beat_q ? record_q[2*AXIS_DW-1:AXIS_DW] : record_q[AXIS_DW-1:0];

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign pop         = rec_done && !rsp_drop && !rec_err;
  assign pop_ring    = rsp_ring;
  assign rec_written = pop;
  assign rec_failed  = rec_done && !rsp_drop && rec_err;
  assign rec_ring    = rsp_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wr_q    <= '0;
      rsp_rd_q    <= '0;
      rsp_count_q <= '0;
    end else begin
      if (issue) begin
        rsp_wr_q <= rsp_wr_q + rptr_t'(1);
      end
      if (rec_done) begin
        rsp_rd_q <= rsp_rd_q + rptr_t'(1);
      end
      rsp_count_q <= rsp_count_q + rcount_t'(issue) - rcount_t'(rec_done);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rsp_ring_q[rsp_wr_q] <= pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_q     <= '0;
      phase_q       <= '1;
      flight_q      <= '0;
      drop_q        <= '0;
      tried_q       <= '0;
      moved_q       <= '0;
      drain_q       <= '0;
      issue_ptr_q   <= '0;
      issue_idx_q   <= '0;
      issue_phase_q <= '1;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic    issue_here;
        logic    done_here;
        logic    pop_here;
        rcount_t flight_next;
        issue_here  = issue && pick == ring_t'(unsigned'(r));
        done_here   = rec_done && rsp_ring == ring_t'(unsigned'(r));
        pop_here    = done_here && !rsp_drop && !rec_err;
        flight_next = flight_q[r] + rcount_t'(issue_here) - rcount_t'(done_here);

        flight_q[r] <= flight_next;

        if (cq_moved[r] || moved_q[r]) begin
          moved_q[r] <= flight_next != '0;
          tried_q[r] <= flight_next;
        end else if ((issue_here && !rewrite[r]) || pop_here) begin
          tried_q[r] <= tried_q[r] + rcount_t'(issue_here && !rewrite[r]) - rcount_t'(pop_here);
        end

        if (done_here && drop_q[r] != '0) begin
          drop_q[r] <= drop_q[r] - rcount_t'(1);
        end else if (done_here && rec_err) begin
          drop_q[r] <= flight_q[r] + rcount_t'(issue_here) - rcount_t'(1);
        end

        if (cq_stopped[r] && flight_q[r] != '0) begin
          drain_q[r] <= 1'b1;
        end else if (flight_q[r] == '0) begin
          drain_q[r] <= 1'b0;
        end

        if (issue_here) begin
          issue_ptr_q[r] <= next_ptr[r] + qptr_t'(1);
          issue_idx_q[r] <= (next_idx[r] + idx_t'(1)) & cq_mask[r];
          if (((next_idx[r] + idx_t'(1)) & cq_mask[r]) == '0) begin
            issue_phase_q[r] <= !next_phase[r];
          end else begin
            issue_phase_q[r] <= next_phase[r];
          end
        end

        // A smaller size drops the high tail bits for good
        if (pop_here) begin
          cq_tail_q[r] <= (cq_tail_q[r] + idx_t'(1)) & cq_mask[r];
          if (((cq_tail_q[r] + idx_t'(1)) & cq_mask[r]) == '0) begin
            phase_q[r] <= !phase_q[r];
          end
        end else if ((cq_tail_q[r] & ~cq_mask[r]) != '0) begin
          cq_tail_q[r] <= cq_tail_q[r] & cq_mask[r];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort search
  // ---------------------------------------------------------------------------
  // The oldest entry of the ring with the tag is the job named. A filled entry
  // has its final status, so the abort then does nothing. The entry filled in
  // this cycle counts as filled, because its completion has already left the
  // stage that applies aborts.
  logic [CQ_DEPTH-1:0] match_q;
  ring_t               search_ring_q;
  logic                search_q;
  qptr_t               found;
  logic                found_any;
  logic                filling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q <= 1'b0;
      match_q  <= '0;
    end else begin
      search_q <= abort_valid;
      if (abort_valid) begin
        for (int i = 0; i < CQ_DEPTH; i++) begin
          match_q[i] <= entry_q[abort_ring][i].tag == abort_tag &&
              qcount_t'(from_head(qptr_t'(unsigned'(i)), head_q[abort_ring])) < count_q[abort_ring];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (abort_valid) begin
      search_ring_q <= abort_ring;
    end
  end

  always_comb begin
    qptr_t at;
    found_any = 1'b0;
    found     = '0;
    for (int k = CQ_DEPTH - 1; k >= 0; k--) begin
      at = head_q[search_ring_q] + qptr_t'(unsigned'(k));
      if (match_q[at]) begin
        found_any = 1'b1;
        found     = at;
      end
    end
  end

  assign filling   = cpl_valid && cpl.ring == search_ring_q && fill_q[search_ring_q] == found;
  assign abort_hit = search_q && found_any && !filled_q[search_ring_q][found] && !filling;
  assign abort_seq = entry_q[search_ring_q][found].seq;

endmodule
