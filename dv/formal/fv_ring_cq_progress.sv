// =============================================================================
// fv_ring_cq_progress.sv : completion records written within a bound
// =============================================================================

// Every input is free except for the rules the ring front end, the decoder
// core and the write port keep. Rings stop and restart, writes fail and the
// write port stalls at will. A ring whose oldest record is complete, and
// which keeps running with room for it, has it written within BOUND cycles
// in which the write port holds no handshake or response back.
module fv_ring_cq_progress
  import spb_pkg::*;
#(
  parameter int BOUND = 26,
  parameter int PEAK  = 16
) (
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
  input  logic [TAG_W-1:0]                         abort_tag
);

  localparam int QW      = $clog2(CQ_DEPTH);
  localparam int COUNT_W = QW + 1;
  localparam int RECS    = 4;
  localparam int RW      = $clog2(RECS);
  localparam int WAIT_W  = $clog2(BOUND + 2);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0]  wait_t;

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
  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_tail;
  logic [NUM_RINGS-1:0][COUNT_W-1:0]       held;
  logic                                    rec_cmd_valid;
  logic [AXI_AW-1:0]                       rec_cmd_addr;
  logic                                    rec_valid;
  logic [AXIS_DW-1:0]                      rec_data;
  logic                                    rec_written;
  logic                                    rec_failed;
  logic [RING_W-1:0]                       rec_ring;
  logic                                    abort_hit;
  logic [SEQ_W-1:0]                        abort_seq;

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
  logic   [NUM_RINGS-1:0] fail_hit;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      push_hit[r] = acc_push && acc_ring == RING_W'(unsigned'(r));
      cpl_hit[r]  = cpl_valid && cpl.ring == RING_W'(unsigned'(r));
      pop_hit[r]  = rec_written && rec_ring == RING_W'(unsigned'(r));
      fail_hit[r] = rec_failed && rec_ring == RING_W'(unsigned'(r));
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
  // write response comes only for a record whose two beats have been sent.
  logic        push_room;
  logic        cpl_owed;
  logic        beat_odd_q;
  logic [RW:0] sent_q;
  logic        sent_end;

  assign push_room = !acc_push || held[acc_ring] < count_t'(unsigned'(CQ_DEPTH));
  assign cpl_owed  = !cpl_valid || open_q[cpl.ring] != '0;
  assign sent_end  = rec_valid && rec_ready && beat_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q <= 1'b0;
      sent_q     <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        beat_odd_q <= !beat_odd_q;
      end
      sent_q <= sent_q + (RW + 1)'(sent_end) - (RW + 1)'(rec_done);
    end
  end

  m_push_room: assume property (@(posedge clk) push_room);

  m_cpl_owed: assume property (@(posedge clk) cpl_owed);

  m_done_owed: assume property (@(posedge clk) !rst_n || !rec_done || sent_q != '0);

  // ---------------------------------------------------------------------------
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // A ring owes a record while its oldest job is complete and not written,
  // and is eligible while it runs and its completion ring has room at
  // CQ_TAIL, or CQ_TAIL is an index written since the last base or size
  // write, which software may have read ahead of the write response (marked
  // in the room checker). A cycle counts when the write port takes the command and the
  // beat offered and returns a response if one is owed. The count starts
  // again when the ring is not eligible, and when a record of the ring is
  // written or its write fails.
  count_t [NUM_RINGS-1:0] done_count;
  logic   [NUM_RINGS-1:0] owing;
  logic   [NUM_RINGS-1:0] cq_room;
  logic   [NUM_RINGS-1:0] eligible;
  logic                   port_moves;
  wait_t  [NUM_RINGS-1:0] waited_q;
  logic   [NUM_RINGS-1:0] bounded;

  assign port_moves = (!rec_cmd_valid || rec_cmd_ready) && (!rec_valid || rec_ready)
                   && (sent_q == '0 || rec_done);

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      done_count[r] = in_queue_q[r] - open_q[r];
      owing[r]      = done_count[r] != '0;
      cq_room[r]    = ((cq_tail[r] + 1'b1) & cq_mask[r]) != (cq_head[r] & cq_mask[r]);
      eligible[r]   = !cq_stopped[r] && (cq_room[r] || u_dut.u_ring_cq_room.marked_q[r] != '0);
      bounded[r]    = !owing[r] || int'(waited_q[r]) < BOUND;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!owing[r] || !eligible[r] || pop_hit[r] || fail_hit[r]) begin
          waited_q[r] <= '0;
        end else if (port_moves && waited_q[r] != '1) begin
          waited_q[r] <= waited_q[r] + 1'b1;
        end
      end
    end
  end

  fv_wait_bound: assert property (@(posedge clk) !rst_n || &bounded);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // Each ring's pointers, fill marks and writes in flight agree with its job
  // counts, as in the order proof. The writer takes four counted cycles a
  // record (pick, command, two beats) and the response queue returns one
  // response a counted cycle. A waiting ring's count plus the counted cycles
  // it can still wait is below BOUND: with its oldest record in flight, the
  // responses ahead of it or the rest of its write, then its own response;
  // otherwise the rest of the write under way, one write of every ring ahead
  // of it in round-robin order, and its own write and response. A ring that
  // drops the responses of a failed write first takes those in, and may then
  // wait for every other ring.
  localparam int WRITE = 4;

  logic [NUM_RINGS-1:0] ring_sized;
  logic [NUM_RINGS-1:0] ring_filled;
  logic [NUM_RINGS-1:0] ring_flight;
  logic                 sent_placed;
  logic [NUM_RINGS-1:0] wait_left;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      int slots;
      ring_sized[r] = u_dut.count_q[r] == in_queue_q[r]
                   && in_queue_q[r] <= count_t'(unsigned'(CQ_DEPTH))
                   && open_q[r] <= in_queue_q[r]
                   && QW'(u_dut.tail_q[r] - u_dut.head_q[r]) == QW'(in_queue_q[r])
                   && QW'(u_dut.fill_q[r] - u_dut.head_q[r]) == QW'(done_count[r]);
      ring_filled[r] = 1'b1;
      for (int i = 0; i < CQ_DEPTH; i++) begin
        if (count_t'(unsigned'(i)) < in_queue_q[r]
            && u_dut.filled_q[r][QW'(u_dut.head_q[r] + QW'(unsigned'(i)))]
               != (count_t'(unsigned'(i)) < done_count[r])) begin
          ring_filled[r] = 1'b0;
        end
      end
      slots = 0;
      for (int k = 0; k < RECS; k++) begin
        if (k < int'(u_dut.rsp_count_q)
            && u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))] == RING_W'(unsigned'(r))) begin
          slots++;
        end
      end
      ring_flight[r] = int'(u_dut.flight_q[r]) == slots
                    && (u_dut.drop_q[r] == '0 || u_dut.drop_q[r] == u_dut.flight_q[r])
                    && (u_dut.drop_q[r] != '0 || count_t'(u_dut.flight_q[r]) <= done_count[r])
                    && (u_dut.drop_q[r] != '0 || u_dut.flight_q[r] == '0
                        || u_dut.issue_ptr_q[r] == QW'(u_dut.head_q[r] + QW'(u_dut.flight_q[r])));
    end
    sent_placed = int'(u_dut.wr_state_q) <= 2
               && beat_odd_q == (int'(u_dut.wr_state_q) == 2 && u_dut.beat_q)
               && int'(u_dut.rsp_count_q) <= RECS
               && RW'(u_dut.rsp_wr_q - u_dut.rsp_rd_q) == RW'(u_dut.rsp_count_q)
               && int'(sent_q) == int'(u_dut.rsp_count_q) - (int'(u_dut.wr_state_q) != 0 ? 1 : 0);
  end

  always_comb begin
    int state;
    int phases;
    int count;
    state  = int'(u_dut.wr_state_q);
    count  = int'(u_dut.rsp_count_q);
    case (state)
      1:       phases = 3;
      2:       phases = u_dut.beat_q ? 1 : 2;
      default: phases = 0;
    endcase
    for (int r = 0; r < NUM_RINGS; r++) begin
      int first;
      int last;
      int ahead;
      int left;
      first = RECS;
      last  = 0;
      for (int k = RECS - 1; k >= 0; k--) begin
        if (k < count && u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))] == RING_W'(unsigned'(r))) begin
          first = k;
        end
      end
      for (int k = 0; k < RECS; k++) begin
        if (k < count && u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))] == RING_W'(unsigned'(r))) begin
          last = k;
        end
      end
      ahead = int'(RING_W'(RING_W'(unsigned'(r)) - u_dut.rr_q));
      if (u_dut.flight_q[r] != '0 && u_dut.drop_q[r] == '0) begin
        left = (state != 0 && first == count - 1 && phases > first) ? phases : first;
        left = left + 1;
      end else if (u_dut.flight_q[r] != '0) begin
        left = (state != 0 && last == count - 1 && phases > last) ? phases : last;
        left = left + 1 + WRITE * (NUM_RINGS + 1) + 2;
      end else if (u_dut.drain_q[r]) begin
        left = WRITE * (NUM_RINGS + 1) + 2;
      end else begin
        left = phases + ((state == 0 && count == RECS) ? 1 : 0) + WRITE * ahead + WRITE + 1;
      end
      wait_left[r] = !owing[r] || !eligible[r] || int'(waited_q[r]) + left <= BOUND;
    end
  end

  fv_ring_sized: assert property (@(posedge clk) !rst_n || &ring_sized);

  fv_ring_filled: assert property (@(posedge clk) !rst_n || &ring_filled);

  fv_ring_flight: assert property (@(posedge clk) !rst_n || &ring_flight);

  fv_sent_placed: assert property (@(posedge clk) !rst_n || sent_placed);

  fv_wait_left: assert property (@(posedge clk) !rst_n || &wait_left);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A record waits PEAK counted cycles, a write of another ring fails while
  // a record waits, and a waiting record is written while CQ_HEAD leaves no
  // room at CQ_TAIL
  logic [NUM_RINGS-1:0] peak;
  logic [NUM_RINGS-1:0] passed;
  logic [NUM_RINGS-1:0] no_room_written;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      peak[r]            = owing[r] && eligible[r] && int'(waited_q[r]) == PEAK;
      passed[r]          = owing[r] && eligible[r] && waited_q[r] != '0 && rec_failed && !fail_hit[r];
      no_room_written[r] = owing[r] && eligible[r] && !cq_room[r] && waited_q[r] != '0 && pop_hit[r];
    end
  end

  c_wait_peak: cover property (@(posedge clk) rst_n && peak != '0);

  c_fail_passed: cover property (@(posedge clk) rst_n && passed != '0);

  c_no_room_written: cover property (@(posedge clk) rst_n && no_room_written != '0);

endmodule
