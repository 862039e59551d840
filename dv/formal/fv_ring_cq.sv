// =============================================================================
// fv_ring_cq.sv : one symbolic job through the completion queues
// =============================================================================

// Every input is free except for the rules below, which the ring front end
// and the decoder core keep. One job, on a ring and at a push chosen by the
// solver, is followed from acceptance to the write of its record.
module fv_ring_cq
  import spb_pkg::*;
(
  input  logic                                     clk,
  input  logic [NUM_RINGS-1:0][AXI_AW-5:0]         cq_line,
  input  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]  cq_mask,
  input  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]  cq_head,
  input  logic [NUM_RINGS-1:0]                     cq_stopped,
  input  logic [NUM_RINGS-1:0]                     cq_moved,
  input  logic                                     acc_push,
  input  logic [RING_W-1:0]                        acc_ring,
  input  logic [TAG_W-1:0]                         acc_tag,
  input  logic [SEQ_W-1:0]                         acc_seq,
  input  logic                                     cpl_valid,
  input  spb_cpl_t                                 cpl,
  input  logic                                     rec_cmd_ready,
  input  logic                                     rec_ready,
  input  logic                                     rec_done,
  input  logic                                     rec_err,
  input  logic                                     abort_valid,
  input  logic [RING_W-1:0]                        abort_ring,
  input  logic [TAG_W-1:0]                         abort_tag,
  input  logic                                     pick
);

  localparam int QW      = $clog2(CQ_DEPTH);
  localparam int COUNT_W = QW + 1;
  localparam int RECS    = 4;
  localparam int RW      = $clog2(RECS);

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic start_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assign rst_n = !start_q;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]         cq_tail;
  logic [NUM_RINGS-1:0][COUNT_W-1:0]               held;
  logic                                            rec_cmd_valid;
  logic [AXI_AW-1:0]                               rec_cmd_addr;
  logic                                            rec_valid;
  logic [AXIS_DW-1:0]                              rec_data;
  logic                                            rec_written;
  logic                                            rec_failed;
  logic [RING_W-1:0]                               rec_ring;
  logic                                            abort_hit;
  logic [SEQ_W-1:0]                                abort_seq;

  spb_ring_cq u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .cq_line      (cq_line),
    .cq_mask      (cq_mask),
    .cq_head      (cq_head),
    .cq_stopped   (cq_stopped),
    .cq_moved     (cq_moved),
    .cq_tail      (cq_tail),
    .held         (held),
    .acc_push     (acc_push),
    .acc_ring     (acc_ring),
    .acc_tag      (acc_tag),
    .acc_seq      (acc_seq),
    .cpl_valid    (cpl_valid),
    .cpl          (cpl),
    .rec_cmd_valid(rec_cmd_valid),
    .rec_cmd_ready(rec_cmd_ready),
    .rec_cmd_addr (rec_cmd_addr),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .rec_done     (rec_done),
    .rec_err      (rec_err),
    .rec_written  (rec_written),
    .rec_failed   (rec_failed),
    .rec_ring     (rec_ring),
    .abort_valid  (abort_valid),
    .abort_ring   (abort_ring),
    .abort_tag    (abort_tag),
    .abort_hit    (abort_hit),
    .abort_seq    (abort_seq)
  );

  // ---------------------------------------------------------------------------
  // Jobs per ring
  // ---------------------------------------------------------------------------
  // in_queue counts jobs accepted and not yet written out, open those not yet
  // completed by the core.
  count_t [NUM_RINGS-1:0] in_queue_q;
  count_t [NUM_RINGS-1:0] open_q;
  logic   [NUM_RINGS-1:0] push_hit;
  logic   [NUM_RINGS-1:0] cpl_hit;
  logic   [NUM_RINGS-1:0] pop_hit;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      push_hit[r] = acc_push && acc_ring == RING_W'(unsigned'(r));
      cpl_hit[r]  = cpl_valid && cpl.ring == RING_W'(unsigned'(r));
      pop_hit[r]  = rec_written && rec_ring == RING_W'(unsigned'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_queue_q <= '0;
      open_q     <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        in_queue_q[r] <= in_queue_q[r] + count_t'(push_hit[r]) - count_t'(pop_hit[r]);
        open_q[r]     <= open_q[r] + count_t'(push_hit[r]) - count_t'(cpl_hit[r]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Jobs are accepted only while the ring has room, a completion names a
  // ring with a job accepted before this cycle and not yet completed, and a
  // write response comes only for a record whose beats have all been sent.
  logic         push_room;
  logic         cpl_owed;
  logic [RW:0]  sent_q;
  logic         sent_end;

  assign push_room = !acc_push || held[acc_ring] < count_t'(unsigned'(CQ_DEPTH));
  assign cpl_owed  = !cpl_valid || open_q[cpl.ring] != '0;
  assign sent_end  = rec_valid && rec_ready && u_dut.beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q + (RW + 1)'(sent_end) - (RW + 1)'(rec_done);
    end
  end

  m_push_room: assume property (@(posedge clk) push_room);

  m_cpl_owed: assume property (@(posedge clk) cpl_owed);

  m_done_owed: assume property (@(posedge clk) !rst_n || !rec_done || sent_q != '0);

  // ---------------------------------------------------------------------------
  // Tracked job
  // ---------------------------------------------------------------------------
  // The ring is a free constant. The first push to it with pick set is the
  // job followed. ahead counts the jobs of the ring still to leave before it,
  // cpl_ahead those still to be completed before it.
  logic [RING_W-1:0]   track_ring_q;
  logic                tracked_q;
  logic                completed_q;
  logic                left_q;
  logic                behind_q;
  count_t              ahead_q;
  count_t              cpl_ahead_q;
  logic [TAG_W-1:0]    track_tag_q;
  logic [SEQ_W-1:0]    track_seq_q;
  spb_cpl_t            track_cpl_q;
  logic                track_push;
  logic                track_cpl;
  logic                track_pop;
  logic                cpl_ring;
  logic                pop_ring;

  always_ff @(posedge clk) begin
    track_ring_q <= track_ring_q;
  end

  assign cpl_ring   = cpl_hit[track_ring_q];
  assign pop_ring   = pop_hit[track_ring_q];
  assign track_push = !tracked_q && pick && push_hit[track_ring_q];
  assign track_cpl  = tracked_q && !completed_q && cpl_ring && cpl_ahead_q == '0;
  assign track_pop  = tracked_q && !left_q && pop_ring && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      completed_q <= 1'b0;
      left_q      <= 1'b0;
      behind_q    <= 1'b0;
      ahead_q     <= '0;
      cpl_ahead_q <= '0;
    end else begin
      if (track_push) begin
        tracked_q   <= 1'b1;
        behind_q    <= in_queue_q[track_ring_q] != count_t'(pop_ring);
        ahead_q     <= in_queue_q[track_ring_q] - count_t'(pop_ring);
        cpl_ahead_q <= open_q[track_ring_q] - count_t'(cpl_ring);
      end else begin
        if (tracked_q && pop_ring && ahead_q != '0) begin
          ahead_q <= ahead_q - count_t'(1);
        end
        if (tracked_q && cpl_ring && cpl_ahead_q != '0) begin
          cpl_ahead_q <= cpl_ahead_q - count_t'(1);
        end
      end
      if (track_cpl) begin
        completed_q <= 1'b1;
      end
      if (track_pop) begin
        left_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_tag_q <= acc_tag;
      track_seq_q <= acc_seq;
    end
    if (track_cpl) begin
      track_cpl_q <= cpl;
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly once, in order
  // ---------------------------------------------------------------------------
  // Nothing leaves a ring that holds no job. The tracked job leaves when every
  // earlier job of its ring has left, after its completion, by the response
  // to the write of its own record, which carries its own identity and its
  // own completion fields.
  logic             record_own;
  logic             pop_owed;
  logic [QW-1:0]    track_at;
  logic             track_issue;
  logic [RECS-1:0]  track_slot_q;

  assign track_at    = QW'(u_dut.head_q[track_ring_q] + QW'(ahead_q));
  assign track_issue = tracked_q && !left_q && u_dut.issue && u_dut.pick == track_ring_q
                    && u_dut.next_ptr[track_ring_q] == track_at;

  always_ff @(posedge clk) begin
    if (u_dut.issue) begin
      track_slot_q[u_dut.rsp_wr_q] <= track_issue;
    end
  end

  always_comb begin
    record_own = u_dut.head_entry.tag == track_tag_q && u_dut.head_entry.seq == track_seq_q
              && u_dut.head_entry.status == track_cpl_q.status && u_dut.head_entry.iters == track_cpl_q.iters
              && u_dut.head_entry.gen == track_cpl_q.gen && u_dut.head_entry.cause == track_cpl_q.cause
              && u_dut.head_entry.harq_erased == track_cpl_q.harq_erased && u_dut.head_entry.op == track_cpl_q.op
              && u_dut.head_entry.slot == track_cpl_q.slot;
    pop_owed = !rec_written || in_queue_q[rec_ring] != '0;
  end

  fv_pop_owed: assert property (@(posedge clk) !rst_n || pop_owed);

  fv_track_completed: assert property (@(posedge clk) !rst_n || !track_issue || completed_q);

  fv_track_record: assert property (@(posedge clk) !rst_n || !track_issue || record_own);

  fv_track_response: assert property (@(posedge clk) !rst_n || !track_pop || track_slot_q[u_dut.rsp_rd_q]);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // Each ring's pointers, fill marks and writer agree with the job counts, and
  // the tracked job sits where its counts place it.
  logic [NUM_RINGS-1:0] ring_sized;
  logic [NUM_RINGS-1:0] ring_filled;
  logic [NUM_RINGS-1:0] ring_flight;
  logic                 slots_placed;
  logic                 sent_placed;
  logic                 track_placed;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      count_t done_count;
      int     slots;
      done_count    = in_queue_q[r] - open_q[r];
      ring_sized[r] = u_dut.count_q[r] == in_queue_q[r]
                   && in_queue_q[r] <= count_t'(unsigned'(CQ_DEPTH))
                   && open_q[r] <= in_queue_q[r]
                   && QW'(u_dut.tail_q[r] - u_dut.head_q[r]) == QW'(in_queue_q[r])
                   && QW'(u_dut.fill_q[r] - u_dut.head_q[r]) == QW'(done_count);
      ring_filled[r] = 1'b1;
      for (int i = 0; i < CQ_DEPTH; i++) begin
        if (count_t'(unsigned'(i)) < in_queue_q[r]
            && u_dut.filled_q[r][QW'(u_dut.head_q[r] + QW'(unsigned'(i)))] != (count_t'(unsigned'(i)) < done_count)) begin
          ring_filled[r] = 1'b0;
        end
      end

      // Writes in flight: every one of a dropping ring is stale, and those of
      // any other ring are of its entries from the head on.
      slots = 0;
      for (int k = 0; k < RECS; k++) begin
        if (k < int'(u_dut.rsp_count_q) && u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))] == RING_W'(unsigned'(r))) begin
          slots++;
        end
      end
      ring_flight[r] = int'(u_dut.flight_q[r]) == slots
                    && (u_dut.drop_q[r] == '0 || u_dut.drop_q[r] == u_dut.flight_q[r])
                    && (u_dut.drop_q[r] != '0 || count_t'(u_dut.flight_q[r]) <= done_count)
                    && (u_dut.drop_q[r] != '0 || u_dut.flight_q[r] == '0
                        || u_dut.issue_ptr_q[r] == QW'(u_dut.head_q[r] + QW'(u_dut.flight_q[r])));
    end
  end

  // A slot of a ring that is not dropping holds the write of the entry its
  // place among the ring's slots names, and its tracked mark says whether that
  // entry is the tracked job.
  always_comb begin
    slots_placed = int'(u_dut.rsp_count_q) <= RECS
                && RW'(u_dut.rsp_wr_q - u_dut.rsp_rd_q) == RW'(u_dut.rsp_count_q);
    for (int k = 0; k < RECS; k++) begin
      logic [RING_W-1:0] ring;
      int                place;
      ring  = u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))];
      place = 0;
      for (int j = 0; j < k; j++) begin
        if (u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(j)))] == ring) begin
          place++;
        end
      end
      if (k < int'(u_dut.rsp_count_q) && u_dut.drop_q[ring] == '0
          && track_slot_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))]
             != (tracked_q && !left_q && ring == track_ring_q && place == int'(ahead_q))) begin
        slots_placed = 1'b0;
      end
    end
  end

  assign sent_placed = int'(u_dut.wr_state_q) <= 2 && int'(sent_q) == int'(u_dut.rsp_count_q) - (int'(u_dut.wr_state_q) != 0 ? 1 : 0);

  count_t        track_done;

  always_comb begin
    track_done   = in_queue_q[track_ring_q] - open_q[track_ring_q];
    track_placed = (!completed_q || tracked_q) && (!left_q || completed_q);
    if (tracked_q && !left_q) begin
      track_placed = track_placed
                  && ahead_q < in_queue_q[track_ring_q]
                  && u_dut.entry_q[track_ring_q][track_at].tag == track_tag_q
                  && u_dut.entry_q[track_ring_q][track_at].seq == track_seq_q
                  && completed_q == (ahead_q < track_done);
      if (completed_q) begin
        track_placed = track_placed
                    && u_dut.entry_q[track_ring_q][track_at].status == track_cpl_q.status
                    && u_dut.entry_q[track_ring_q][track_at].iters == track_cpl_q.iters
                    && u_dut.entry_q[track_ring_q][track_at].gen == track_cpl_q.gen
                    && u_dut.entry_q[track_ring_q][track_at].cause == track_cpl_q.cause
                    && u_dut.entry_q[track_ring_q][track_at].harq_erased == track_cpl_q.harq_erased
                    && u_dut.entry_q[track_ring_q][track_at].op == track_cpl_q.op
                    && u_dut.entry_q[track_ring_q][track_at].slot == track_cpl_q.slot;
      end else begin
        track_placed = track_placed && cpl_ahead_q == ahead_q - track_done;
      end
    end
  end

  fv_ring_sized: assert property (@(posedge clk) !rst_n || &ring_sized);

  fv_ring_filled: assert property (@(posedge clk) !rst_n || &ring_filled);

  fv_ring_flight: assert property (@(posedge clk) !rst_n || &ring_flight);

  fv_slots_placed: assert property (@(posedge clk) !rst_n || slots_placed);

  fv_sent_placed: assert property (@(posedge clk) !rst_n || sent_placed);

  fv_track_placed: assert property (@(posedge clk) !rst_n || track_placed);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // The tracked job leaves behind an earlier job of its ring, and with a later
  // one still queued
  c_track_behind: cover property (@(posedge clk) rst_n && track_pop && behind_q);

  c_track_ahead: cover property (@(posedge clk)
    rst_n && track_pop && in_queue_q[track_ring_q] > count_t'(1));

  c_write_failed: cover property (@(posedge clk) rst_n && tracked_q && !left_q && ahead_q == '0 && rec_failed);

endmodule
