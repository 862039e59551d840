// =============================================================================
// spb_ring_cq_order_checker.sv : records leave once, in acceptance order
// =============================================================================

module spb_ring_cq_order_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                  acc_push,
  input logic     [RING_W-1:0] acc_ring,
  input logic     [ TAG_W-1:0] acc_tag,
  input logic     [ SEQ_W-1:0] acc_seq,
  input logic                  cpl_valid,
  input spb_cpl_t              cpl,

  input logic [NUM_RINGS-1:0] ready,
  input logic                 issue,
  input logic [   RING_W-1:0] pick,
  input logic                 rsp_full,
  input logic                 rec_cmd_valid,
  input logic                 rec_cmd_ready,
  input logic                 rec_valid,
  input logic                 rec_ready,
  input logic [  AXIS_DW-1:0] rec_data,
  input logic                 counted,
  input logic                 rec_done,
  input logic                 rec_err,
  input logic                 rec_written,
  input logic [   RING_W-1:0] rec_ring,
  input logic                 rec_failed,

  input logic [NUM_RINGS-1:0]                    cq_stopped,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_mask,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_head,
  input logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_tail
);

  // ---------------------------------------------------------------------------
  // Jobs of each ring in acceptance order
  // ---------------------------------------------------------------------------
  // A job is completed by the first completion of its ring after all earlier
  // jobs of the ring have theirs.
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SEQ_W-1:0]  seq;
    logic              completed;
    spb_cpl_t          cpl;
  } job_t;

  job_t jobs_q [NUM_RINGS][$];
  int   done_q [NUM_RINGS];

  // The model takes a completion, then a written record, then an acceptance,
  // the order the queue itself applies them in.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        jobs_q[r].delete();
        done_q[r] = 0;
      end
    end else begin
      if (cpl_valid && done_q[cpl.ring] < jobs_q[cpl.ring].size()) begin
        jobs_q[cpl.ring][done_q[cpl.ring]].completed = 1'b1;
        jobs_q[cpl.ring][done_q[cpl.ring]].cpl       = cpl;
        done_q[cpl.ring]                             = done_q[cpl.ring] + 1;
      end
      if (rec_written && jobs_q[rec_ring].size() != 0) begin
        if (jobs_q[rec_ring][0].completed) begin
          done_q[rec_ring] = done_q[rec_ring] - 1;
        end
        void'(jobs_q[rec_ring].pop_front());
      end
      if (acc_push) begin
        jobs_q[acc_ring].push_back('{tag: acc_tag, seq: acc_seq, completed: 1'b0, cpl: '0});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records on the write data port, in write order
  // ---------------------------------------------------------------------------
  // A record is two beats, low half first. Write responses return in write
  // order, so the oldest record sent is the one a response ends.
  spb_cpl_rec_t         sent_q   [$];
  logic [AXIS_DW-1:0]   low_q;
  logic                 high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q.delete();
      high_q = 1'b0;
    end else begin
      if (rec_done && sent_q.size() != 0) begin
        void'(sent_q.pop_front());
      end
      if (rec_valid && rec_ready) begin
        if (high_q) begin
          sent_q.push_back(spb_cpl_rec_t'({rec_data, low_q}));
        end
        low_q  = rec_data;
        high_q = !high_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record against the oldest job of its ring
  // ---------------------------------------------------------------------------
  logic         written_owed;
  logic         written_own;
  logic         sent_owed;
  job_t         oldest;
  spb_cpl_rec_t record;

  always_comb begin
    sent_owed    = sent_q.size() != 0;
    record       = sent_owed ? sent_q[0] : '0;
    written_owed = jobs_q[rec_ring].size() != 0;
    oldest       = written_owed ? jobs_q[rec_ring][0] : '0;
    written_own  = oldest.completed
                && record.tag == oldest.tag && record.seq == oldest.seq
                && record.status == oldest.cpl.status && record.iters == oldest.cpl.iters
                && record.gen == oldest.cpl.gen && record.cause == oldest.cpl.cause
                && record.harq_erased == oldest.cpl.harq_erased && record.op == oldest.cpl.op
                && record.slot == oldest.cpl.slot;
  end

  a_written_ok :
  assert property (@(posedge clk) disable iff (!rst_n) rec_written == (counted && rec_done && !rec_err))
  else $error("record counted as written %0d against its write response", rec_written);

  a_failed_ok :
  assert property (@(posedge clk) disable iff (!rst_n) rec_failed == (counted && rec_done && rec_err))
  else $error("record counted as failed %0d against its write response", rec_failed);

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done |-> sent_owed)
  else $error("record write response with no record sent");

  a_written_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_written |-> written_owed)
  else $error("record written for ring %0d, which holds no job", rec_ring);

  a_written_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_written && written_owed |-> written_own)
  else
    $error(
        "ring %0d record tag %0h seq %0d is not its oldest completed job (tag %0h seq %0d)",
        rec_ring,
        record.tag,
        record.seq,
        oldest.tag,
        oldest.seq
    );

  // ---------------------------------------------------------------------------
  // Issue within the bound
  // ---------------------------------------------------------------------------
  // A record ready to go is issued within BASE cycles plus the cycles in which
  // the write side held the command or a beat, or had every response slot in
  // use: the rest of the write under way, then one write of every other ring
  // with its pick. A failed write in the wait voids the count, as the record
  // may go round again.
  localparam int WRITE_CYCLES = 4;
  localparam int BASE = (NUM_RINGS - 1) * WRITE_CYCLES + WRITE_CYCLES - 1;

  int unsigned          wait_q   [NUM_RINGS];
  int unsigned          stalls_q [NUM_RINGS];
  logic [NUM_RINGS-1:0] clean_q;
  logic                 stalled;

  assign stalled = (rec_cmd_valid && !rec_cmd_ready) || (rec_valid && !rec_ready) || rsp_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        wait_q[r]   <= 0;
        stalls_q[r] <= 0;
      end
      clean_q <= '1;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!ready[r] || (issue && pick == RING_W'(unsigned'(r)))) begin
          wait_q[r]   <= 0;
          stalls_q[r] <= 0;
          clean_q[r]  <= 1'b1;
        end else begin
          wait_q[r]   <= wait_q[r] + 1;
          stalls_q[r] <= stalls_q[r] + (stalled ? 1 : 0);
          if (rec_failed) begin
            clean_q[r] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_wait
    a_record_wait :
    assert property (@(posedge clk) disable iff (!rst_n) clean_q[r] |-> wait_q[r] <= BASE + stalls_q[r])
    else $error("ring %0d record ready %0d cycles with %0d stalled", r, wait_q[r], stalls_q[r]);
  end

  // ---------------------------------------------------------------------------
  // Record written within the bound
  // ---------------------------------------------------------------------------
  // A ring whose oldest job is complete has its record written within
  // WRITE_BOUND cycles in which the write port takes the command and beat
  // offered and returns a response owed, counted while the ring runs with
  // room at CQ_TAIL. The count starts again when the ring stops or is full,
  // and at each record of the ring written or failed.
  localparam int WRITE_BOUND = 26;

  int unsigned          in_ring_q [NUM_RINGS];
  int unsigned          open_q    [NUM_RINGS];
  int unsigned          moved_q   [NUM_RINGS];
  int unsigned          owed_q;
  logic                 odd_q;
  logic                 port_moves;
  logic [NUM_RINGS-1:0] eligible;

  assign port_moves = (!rec_cmd_valid || rec_cmd_ready) && (!rec_valid || rec_ready) && (owed_q == 0 || rec_done);

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      eligible[r] = !cq_stopped[r] && ((cq_tail[r] + 1'b1) & cq_mask[r]) != (cq_head[r] & cq_mask[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        in_ring_q[r] <= 0;
        open_q[r]    <= 0;
        moved_q[r]   <= 0;
      end
      owed_q <= 0;
      odd_q  <= 1'b0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic push;
        logic done;
        logic left;
        logic ended;
        push  = acc_push && acc_ring == RING_W'(unsigned'(r));
        done  = cpl_valid && cpl.ring == RING_W'(unsigned'(r));
        left  = rec_written && rec_ring == RING_W'(unsigned'(r));
        ended = (rec_written || rec_failed) && rec_ring == RING_W'(unsigned'(r));
        in_ring_q[r] <= in_ring_q[r] + (push ? 1 : 0) - (left ? 1 : 0);
        open_q[r]    <= open_q[r] + (push ? 1 : 0) - (done ? 1 : 0);
        if (in_ring_q[r] == open_q[r] || !eligible[r] || ended) begin
          moved_q[r] <= 0;
        end else if (port_moves) begin
          moved_q[r] <= moved_q[r] + 1;
        end
      end
      if (rec_valid && rec_ready) begin
        odd_q <= !odd_q;
      end
      owed_q <= owed_q + ((rec_valid && rec_ready && odd_q) ? 1 : 0) - (rec_done ? 1 : 0);
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_written
    a_record_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_ring_q[r] != open_q[r] && eligible[r] |-> moved_q[r] < WRITE_BOUND)
    else $error("ring %0d record complete for %0d cycles of a moving write port", r, moved_q[r]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_cpl_converged :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.status == ST_CONVERGED);

  c_cpl_failed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.status == ST_FAILED);

  c_cpl_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.status == ST_ABORTED);

  c_cpl_bad_profile :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.status == ST_BAD_PROFILE);

  c_cause_profile_bad :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_PROFILE_BAD);

  c_cause_not_committed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_NOT_COMMITTED);

  c_cause_length :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_LENGTH);

  c_cause_sw_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_SW_ABORT);

  c_cause_axi_read :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_AXI_READ);

  c_cause_axi_write :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_AXI_WRITE);

  c_cause_not_encodable :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.cause == CAUSE_NOT_ENCODABLE);

  c_harq_erased :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl.harq_erased);

  c_record_error :
  cover property (@(posedge clk) disable iff (!rst_n) rec_err);

  c_record_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_full);

  c_records_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) sent_q.size() > 1);

endmodule
