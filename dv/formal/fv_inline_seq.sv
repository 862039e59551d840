// =============================================================================
// fv_inline_seq.sv : Inline jobs reach the core once, in order
// =============================================================================

// Every input is free, except for the rules of the progress bound. One job,
// accepted at a push chosen by the solver, is followed from acceptance to its
// handshake with the core.
module fv_inline_seq
  import spb_pkg::*;
#(
  parameter int JOB_DEPTH   = 2,
  parameter int ERASED_W    = 3,
  parameter int BURST_BEATS = 2,
  parameter int RR_BEATS    = 2
) (
  input  logic                                clk,
  input  logic                                fe_job_valid,
  input  spb_job_t                            fe_job,
  input  spb_prof_hdr_t                       fe_job_hdr,
  input  spb_prof_derived_t                   fe_job_derived,
  input  logic [LLR_CNT_W-1:0]                fe_job_llrs,
  input  logic                                fe_job_fail,
  input  spb_cause_e                          fe_job_cause,
  input  logic                                fe_job_has_data,
  input  logic                                fe_busy,
  input  logic [SEQ_W-1:0]                    fe_next_seq,
  input  logic                                buf_valid,
  input  logic [AXIS_DW-1:0]                  buf_data,
  input  logic                                sj_ready,
  input  logic                                sj_erase,
  input  logic                                sj_busy,
  input  logic                                rr_job_ready,
  input  logic                                rr_tx_ready,
  input  logic                                rr_llr_valid,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data,
  input  logic                                rr_llr_last,
  input  logic                                rr_done_valid,
  input  logic                                rr_done_length_error,
  input  logic                                core_job_ready,
  input  logic                                core_llr_ready,
  input  logic                                res_taken,
  input  logic [ERASED_W-1:0]                 res_seq,
  input  logic                                abort_valid,
  input  logic                                pick
);

  localparam int QW        = $clog2(JOB_DEPTH);
  localparam int COUNT_W   = QW + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // Head states of the sequencer
  localparam logic [2:0] H_IDLE   = 3'd0;
  localparam logic [2:0] H_PREP   = 3'd1;
  localparam logic [2:0] H_LOCK   = 3'd2;
  localparam logic [2:0] H_ISSUE  = 3'd3;
  localparam logic [2:0] H_DRAIN  = 3'd4;
  localparam logic [2:0] H_FAILED = 3'd5;
  localparam logic [2:0] H_LONE   = 3'd6;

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
  logic                                fe_job_ready;
  logic                                fe_abort;
  logic                                buf_ready;
  logic                                buf_last;
  logic                                sj_valid;
  logic [HARQ_W-1:0]                   sj_proc;
  logic [SLOT_W-1:0]                   sj_slot;
  logic [GEN_W-1:0]                    sj_gen;
  logic                                sj_new_data;
  logic [LLR_CNT_W-1:0]                sj_llrs;
  logic                                sj_abort;
  logic                                sj_end;
  logic                                rr_job_valid;
  logic [COL_W-1:0]                    rr_job_n;
  logic [FIELD_M_W-1:0]                rr_job_m;
  logic [COL_W-1:0]                    rr_job_k;
  logic [COL_W-1:0]                    rr_job_punct;
  logic [LLR_CNT_W-1:0]                rr_job_llrs;
  logic                                rr_job_new_data;
  logic                                rr_job_erase;
  logic                                rr_tx_valid;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_tx_data;
  logic                                rr_tx_last;
  logic                                rr_llr_ready;
  logic                                rr_done_ready;
  logic                                core_job_valid;
  spb_job_t                            core_job;
  spb_prof_hdr_t                       core_job_hdr;
  spb_prof_derived_t                   core_job_derived;
  logic                                core_llr_valid;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data;
  logic                                core_llr_last;
  logic                                core_llr_abort;
  spb_cause_e                          core_llr_cause;
  logic                                core_abort_valid;
  logic [SEQ_W-1:0]                    core_abort_seq;
  logic                                res_erased;

  spb_inline_seq #(
    .JOB_DEPTH (JOB_DEPTH),
    .ERASED_W  (ERASED_W)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fe_job_valid         (fe_job_valid),
    .fe_job_ready         (fe_job_ready),
    .fe_job               (fe_job),
    .fe_job_hdr           (fe_job_hdr),
    .fe_job_derived       (fe_job_derived),
    .fe_job_llrs          (fe_job_llrs),
    .fe_job_fail          (fe_job_fail),
    .fe_job_cause         (fe_job_cause),
    .fe_job_has_data      (fe_job_has_data),
    .fe_busy              (fe_busy),
    .fe_next_seq          (fe_next_seq),
    .fe_abort             (fe_abort),
    .buf_valid            (buf_valid),
    .buf_ready            (buf_ready),
    .buf_data             (buf_data),
    .buf_last             (buf_last),
    .sj_valid             (sj_valid),
    .sj_ready             (sj_ready),
    .sj_proc              (sj_proc),
    .sj_slot              (sj_slot),
    .sj_gen               (sj_gen),
    .sj_new_data          (sj_new_data),
    .sj_llrs              (sj_llrs),
    .sj_erase             (sj_erase),
    .sj_abort             (sj_abort),
    .sj_end               (sj_end),
    .sj_busy              (sj_busy),
    .rr_job_valid         (rr_job_valid),
    .rr_job_ready         (rr_job_ready),
    .rr_job_n             (rr_job_n),
    .rr_job_m             (rr_job_m),
    .rr_job_k             (rr_job_k),
    .rr_job_punct         (rr_job_punct),
    .rr_job_llrs          (rr_job_llrs),
    .rr_job_new_data      (rr_job_new_data),
    .rr_job_erase         (rr_job_erase),
    .rr_tx_valid          (rr_tx_valid),
    .rr_tx_ready          (rr_tx_ready),
    .rr_tx_data           (rr_tx_data),
    .rr_tx_last           (rr_tx_last),
    .rr_llr_valid         (rr_llr_valid),
    .rr_llr_ready         (rr_llr_ready),
    .rr_llr_data          (rr_llr_data),
    .rr_llr_last          (rr_llr_last),
    .rr_done_valid        (rr_done_valid),
    .rr_done_ready        (rr_done_ready),
    .rr_done_length_error (rr_done_length_error),
    .core_job_valid       (core_job_valid),
    .core_job_ready       (core_job_ready),
    .core_job             (core_job),
    .core_job_hdr         (core_job_hdr),
    .core_job_derived     (core_job_derived),
    .core_llr_valid       (core_llr_valid),
    .core_llr_ready       (core_llr_ready),
    .core_llr_data        (core_llr_data),
    .core_llr_last        (core_llr_last),
    .core_llr_abort       (core_llr_abort),
    .core_llr_cause       (core_llr_cause),
    .core_abort_valid     (core_abort_valid),
    .core_abort_seq       (core_abort_seq),
    .res_taken            (res_taken),
    .res_seq              (res_seq),
    .res_erased           (res_erased),
    .abort_valid          (abort_valid)
  );

  // ---------------------------------------------------------------------------
  // Job counts
  // ---------------------------------------------------------------------------
  // in_queue counts jobs accepted and not yet popped, owed those accepted
  // and not yet handed to the core.
  logic   acc_push;
  logic   issue;
  logic   pop;
  count_t in_queue_q;
  count_t owed_q;

  assign acc_push = fe_job_valid && fe_job_ready;
  assign issue    = core_job_valid && core_job_ready;
  assign pop      = u_dut.q_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_queue_q <= '0;
      owed_q     <= '0;
    end else begin
      in_queue_q <= in_queue_q + count_t'(acc_push) - count_t'(pop);
      owed_q     <= owed_q + count_t'(acc_push) - count_t'(issue);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked job
  // ---------------------------------------------------------------------------
  // The first push with pick set is the job followed. ahead counts the jobs
  // still to be issued before it, place the queue entries before it.
  logic     tracked_q;
  logic     issued_q;
  logic     popped_q;
  logic     behind_q;
  count_t   ahead_q;
  count_t   place_q;
  spb_job_t track_job_q;
  logic     track_push;
  logic     track_issue;
  logic     track_pop;

  assign track_push  = !tracked_q && pick && acc_push;
  assign track_issue = tracked_q && !issued_q && issue && ahead_q == '0;
  assign track_pop   = tracked_q && !popped_q && pop && place_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      issued_q  <= 1'b0;
      popped_q  <= 1'b0;
      behind_q  <= 1'b0;
      ahead_q   <= '0;
      place_q   <= '0;
    end else begin
      if (track_push) begin
        tracked_q <= 1'b1;
        behind_q  <= owed_q != count_t'(issue);
        ahead_q   <= owed_q - count_t'(issue);
        place_q   <= in_queue_q - count_t'(pop);
      end else begin
        if (tracked_q && issue && ahead_q != '0) begin
          ahead_q <= ahead_q - count_t'(1);
        end
        if (tracked_q && pop && place_q != '0) begin
          place_q <= place_q - count_t'(1);
        end
      end
      if (track_issue) begin
        issued_q <= 1'b1;
      end
      if (track_pop) begin
        popped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_job_q <= fe_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly once, in order
  // ---------------------------------------------------------------------------
  // Nothing is issued while every accepted job has been, and the tracked job
  // is issued when every earlier job has been, with its own fields.
  logic issue_owed;

  assign issue_owed = !issue || owed_q != '0;

  fv_issue_owed: assert property (@(posedge clk) !rst_n || issue_owed);

  fv_track_job: assert property (@(posedge clk) !rst_n || !track_issue || core_job == track_job_q);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // The queue pointers agree with the counts, the head is issued exactly in
  // the states that hold it after its handshake, and the tracked job sits
  // where its counts place it.
  logic   head_issued;
  logic   queue_sized;
  logic   track_placed;
  logic   [QW-1:0] track_at;

  assign head_issued = (u_dut.state_q == H_ISSUE && u_dut.job_sent_q)
                    || u_dut.state_q == H_LONE;

  always_comb begin
    queue_sized = u_dut.q_count_q == in_queue_q
               && in_queue_q <= count_t'(unsigned'(JOB_DEPTH))
               && u_dut.q_wr_q == QW'(u_dut.q_rd_q + QW'(in_queue_q))
               && owed_q == in_queue_q - count_t'(head_issued)
               && (u_dut.state_q == H_IDLE || in_queue_q != '0)
               && !(u_dut.state_q == H_ISSUE && u_dut.job_sent_q && u_dut.rr_sent_q);

    track_at     = QW'(u_dut.q_rd_q + QW'(place_q));
    track_placed = (!issued_q || tracked_q) && (!popped_q || issued_q);
    if (tracked_q && !popped_q) begin
      track_placed = track_placed
                  && place_q < in_queue_q
                  && u_dut.queue_q[track_at].job == track_job_q
                  && issued_q == (place_q == '0 && head_issued);
      if (!issued_q) begin
        track_placed = track_placed && ahead_q == place_q - count_t'(head_issued);
      end
    end
  end

  fv_queue_sized: assert property (@(posedge clk) !rst_n || queue_sized);

  fv_track_placed: assert property (@(posedge clk) !rst_n || track_placed);

`ifdef PROGRESS
  // ---------------------------------------------------------------------------
  // Front end and rate recovery
  // ---------------------------------------------------------------------------
  // A job comes from the front end once its burst has ended, with 1 to
  // BURST_BEATS beats in the burst buffer unless it failed, and names at most
  // as many LLRs as those beats hold. Rate recovery runs one job at a time.
  // It returns 1 to RR_BEATS beats of combined LLRs, the last one no earlier
  // than the last transmitted beat, and then ends the job with rr_done. Every
  // other input is free, so aborts, failed jobs, length errors and stalls on
  // every port come at any time.
  localparam int RR_W = $clog2(RR_BEATS + 1);

  logic            rr_job_fire;
  logic            rr_tx_fire;
  logic            rr_llr_fire;
  logic            rr_done_fire;
  logic            rr_active_q;
  logic            rr_tx_done_q;
  logic            rr_llr_done_q;
  logic [RR_W-1:0] rr_beats_q;
  logic            rr_llr_owed;
  logic            rr_done_owed;

  assign rr_job_fire  = rr_job_valid && rr_job_ready;
  assign rr_tx_fire   = rr_tx_valid && rr_tx_ready;
  assign rr_llr_fire  = rr_llr_valid && rr_llr_ready;
  assign rr_done_fire = rr_done_valid && rr_done_ready;
  assign rr_llr_owed  = rr_active_q && !rr_llr_done_q;
  assign rr_done_owed = rr_active_q && rr_llr_done_q && rr_tx_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_active_q   <= 1'b0;
      rr_tx_done_q  <= 1'b0;
      rr_llr_done_q <= 1'b0;
      rr_beats_q    <= '0;
    end else if (rr_job_fire) begin
      rr_active_q   <= 1'b1;
      rr_tx_done_q  <= 1'b0;
      rr_llr_done_q <= 1'b0;
      rr_beats_q    <= '0;
    end else begin
      if (rr_done_fire) begin
        rr_active_q <= 1'b0;
      end
      if (rr_tx_fire && rr_tx_last) begin
        rr_tx_done_q <= 1'b1;
      end
      if (rr_llr_fire) begin
        rr_beats_q <= rr_beats_q + RR_W'(1);
        if (rr_llr_last) begin
          rr_llr_done_q <= 1'b1;
        end
      end
    end
  end

  m_rr_one_job: assume property (@(posedge clk) !rst_n || !rr_job_ready || !rr_active_q);

  m_rr_llr_owed: assume property (@(posedge clk) !rst_n || !rr_llr_valid || rr_llr_owed);

  m_rr_llr_last: assume property (@(posedge clk)
    !rst_n || !rr_llr_valid || rr_llr_last || int'(rr_beats_q) < RR_BEATS - 1);

  m_rr_llr_after_tx: assume property (@(posedge clk)
    !rst_n || !rr_llr_valid || !rr_llr_last || rr_tx_done_q || (rr_tx_fire && rr_tx_last));

  m_rr_done_owed: assume property (@(posedge clk) !rst_n || !rr_done_valid || rr_done_owed);

  m_burst_stored: assume property (@(posedge clk) !fe_job_valid || fe_job_has_data == !fe_job_fail);

  m_short_burst: assume property (@(posedge clk)
    !fe_job_valid || ((fe_job_fail || fe_job_llrs != '0) && int'(fe_job_llrs) <= BURST_BEATS * LLRS_PER_BEAT));

  // ---------------------------------------------------------------------------
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // A cycle counts when every port the sequencer waits on moves: each valid
  // it drives is taken, the burst buffer offers a beat while the sequencer
  // reads a burst, rate recovery offers its owed beat or end, a rate recovery
  // job waits only on the job before it, and no HARQ stream is busy. The
  // tracked job is issued within BOUND counted cycles of its acceptance.
  //
  // The beats of the burst buffer are not counted against accepted jobs,
  // because a job locked while the burst before it is still read leaves the
  // rest of that burst in the buffer, which a free sj_busy allows here.
  //
  // The longest wait is behind a job that is marked in H_IDLE and drains its
  // burst after the one before it, or behind a good job that waits for the
  // rate recovery job before it.
  localparam int DRAIN_WAIT = 2 * BURST_BEATS + 3 + (BURST_BEATS > 2 ? BURST_BEATS + 1 : 3);
  localparam int ISSUE_WAIT = (RR_BEATS > 1 ? RR_BEATS + 4 : 5) + (BURST_BEATS > 2 ? 2 * BURST_BEATS - 1 : 3);
  localparam int BOUND      = (DRAIN_WAIT > ISSUE_WAIT ? DRAIN_WAIT : ISSUE_WAIT) + 1;
  localparam int WAIT_W     = $clog2(BOUND) + 1;

  logic              offered;
  logic [WAIT_W-1:0] waited_q;

  assign offered = (!core_job_valid || core_job_ready)
                && (!core_llr_valid || core_llr_ready)
                && (!sj_valid || sj_ready) && !sj_busy
                && (!rr_job_valid || rr_job_ready || rr_active_q)
                && (!rr_tx_valid || rr_tx_ready)
                && (!u_dut.tx_active_q || buf_valid)
                && (!rr_llr_owed || rr_llr_valid)
                && (!rr_done_owed || rr_done_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else if (track_push) begin
      waited_q <= '0;
    end else if (tracked_q && !issued_q && offered && waited_q != '1) begin
      waited_q <= waited_q + WAIT_W'(1);
    end
  end

  fv_wait_bound: assert property (@(posedge clk) !rst_n || !tracked_q || issued_q || int'(waited_q) < BOUND);

  // The tracked job waits BOUND - 1 counted cycles
  c_wait_peak: cover property (@(posedge clk)
    rst_n && tracked_q && !issued_q && int'(waited_q) == BOUND - 1);

  // ---------------------------------------------------------------------------
  // Lemmas for the bound
  // ---------------------------------------------------------------------------
  // Queue entries with a burst name 1 to BURST_BEATS beats of LLRs, and an
  // entry without one has failed.
  localparam int LLR_MAX = BURST_BEATS * LLRS_PER_BEAT;

  logic [JOB_DEPTH-1:0]                slot_has_data;
  logic [JOB_DEPTH-1:0]                slot_fail;
  logic [JOB_DEPTH-1:0][LLR_CNT_W-1:0] slot_llrs;
  logic [QW-1:0]                       slot_offset;
  logic                                entries_sized;

  for (genvar slot = 0; slot < JOB_DEPTH; slot++) begin : g_slot
    assign slot_has_data[slot] = u_dut.queue_q[slot].has_data;
    assign slot_fail[slot]     = u_dut.queue_q[slot].fail;
    assign slot_llrs[slot]     = u_dut.queue_q[slot].llrs;
  end

  always_comb begin
    entries_sized = 1'b1;
    slot_offset   = '0;
    for (int slot = 0; slot < JOB_DEPTH; slot++) begin
      slot_offset = QW'(unsigned'(slot)) - u_dut.q_rd_q;
      if (count_t'(slot_offset) < in_queue_q) begin
        if (slot_has_data[slot]) begin
          entries_sized = entries_sized && slot_llrs[slot] != '0 && int'(slot_llrs[slot]) <= LLR_MAX;
        end else begin
          entries_sized = entries_sized && slot_fail[slot];
        end
      end
    end
  end

  fv_entries_sized: assert property (@(posedge clk) !rst_n || entries_sized);

  // Head states agree with the head entry, the burst readout and rate
  // recovery.
  logic head_agrees;
  logic readout_agrees;
  logic rr_agrees;

  always_comb begin
    head_agrees = int'(u_dut.state_q) <= int'(H_LONE);
    case (u_dut.state_q)
      H_PREP, H_LOCK: head_agrees = head_agrees && u_dut.head.has_data;
      H_ISSUE:    head_agrees = head_agrees && u_dut.head.has_data && (!u_dut.rr_sent_q || u_dut.job_sent_q);
      H_DRAIN:    head_agrees = head_agrees && u_dut.head.fail && u_dut.head.has_data;
      H_FAILED:   head_agrees = head_agrees && u_dut.head.fail;
      H_LONE:     head_agrees = head_agrees && u_dut.head.fail && u_dut.head.job.copy_ok;
      default:    ;
    endcase

    readout_agrees = (!u_dut.tx_active_q
                      || (u_dut.tx_count_q <= u_dut.tx_final_q && int'(u_dut.tx_final_q) < BURST_BEATS))
                  && (u_dut.tx_active_q && u_dut.tx_drain_q) == (u_dut.state_q == H_DRAIN);

    rr_agrees = (!rr_llr_done_q || rr_tx_done_q)
             && int'(rr_beats_q) <= RR_BEATS
             && (!rr_active_q || rr_llr_done_q || int'(rr_beats_q) < RR_BEATS);
  end

  fv_head_agrees: assert property (@(posedge clk) !rst_n || head_agrees);

  fv_readout_agrees: assert property (@(posedge clk) !rst_n || readout_agrees);

  fv_rr_agrees: assert property (@(posedge clk) !rst_n || rr_agrees);

  // ---------------------------------------------------------------------------
  // Counted cycles still to come
  // ---------------------------------------------------------------------------
  // left bounds the counted cycles before the tracked job is issued. It takes
  // the longer of the paths still open: a good head can be marked while it
  // waits in H_IDLE and then drains its burst instead.
  int tx_left;
  int rr_left;
  int head_beats;
  int track_beats;
  int head_lone;
  int track_lone;
  int head_cost;
  int left;

  logic   [LLR_CNT_W-1:0] track_llrs;
  logic                   track_fail;
  logic                   track_has_data;
  logic                   track_copy_ok;

  assign track_llrs     = u_dut.queue_q[track_at].llrs;
  assign track_fail     = u_dut.queue_q[track_at].fail;
  assign track_has_data = u_dut.queue_q[track_at].has_data;
  assign track_copy_ok  = u_dut.queue_q[track_at].job.copy_ok;
  assign head_beats     = beats_of(u_dut.head.llrs);
  assign track_beats    = beats_of(track_llrs);

  function automatic int beats_of(logic [LLR_CNT_W-1:0] llrs);
    return int'((LLR_CNT_W + 1)'(llrs) + (LLR_CNT_W + 1)'(LLRS_PER_BEAT - 1) >> $clog2(LLRS_PER_BEAT));
  endfunction

  function automatic int max_of(int first, int second);
    return first > second ? first : second;
  endfunction

  // A good head ahead in H_ISSUE before its core handshake, with tx beats of
  // its burst to read and rr counted cycles left to the rate recovery job
  // before it. The start of its stream clears the drop of that job, so while
  // it owes beats one more abort beat can hold it.
  function automatic int issue_cost(int rr, logic owed);
    return max_of(1, rr + int'(owed)) + 1;
  endfunction

  function automatic int issue_left(int rr, logic owed, int tx);
    return issue_cost(rr, owed) + track_idle(max_of(0, tx - issue_cost(rr, owed)));
  endfunction

  // The same head steps counted cycles before it reaches H_ISSUE. Its burst
  // is taken as loaded in the last of them, which leaves the most to read.
  function automatic int lock_left(int steps, int rr, logic owed);
    return steps + issue_left(max_of(0, rr - steps), owed && rr > steps, head_beats);
  endfunction

  // The tracked job at the head in H_IDLE, with tx beats still to read
  function automatic int track_idle(int tx);
    if (track_fail && !track_has_data) begin
      return 1;
    end else if (track_fail) begin
      return tx + 1 + track_beats;
    end
    return max_of(3, tx + 1 + track_beats);
  endfunction

  always_comb begin
    tx_left     = u_dut.tx_active_q ? int'(u_dut.tx_final_q) - int'(u_dut.tx_count_q) + 1 : 0;
    rr_left     = !rr_active_q ? 0
                : rr_llr_done_q ? 1
                : RR_BEATS - int'(rr_beats_q) + 1
                  + int'(!u_dut.llr_drop_q
                         && (u_dut.llr_abort_pend_q || u_dut.stream_abort_q || u_dut.stream_active_q));
    head_lone   = int'(u_dut.head.job.copy_ok);
    track_lone  = int'(track_copy_ok);
    head_cost   = 0;
    left        = 0;

    if (place_q != '0) begin
      // Counted cycles until the job ahead leaves the queue, then those of
      // the tracked job at the head
      case (u_dut.state_q)
        H_IDLE: begin
          if (u_dut.head.fail && !u_dut.head.has_data) begin
            head_cost = 2 + head_lone;
            left      = head_cost + track_idle(max_of(0, tx_left - head_cost));
          end else begin
            left = tx_left + 2 + head_beats + head_lone + track_idle(0);
            if (!u_dut.head.fail) begin
              left = max_of(left, lock_left(3, rr_left, rr_llr_owed));
            end
          end
        end
        H_PREP: left = lock_left(2, rr_left, rr_llr_owed);
        H_LOCK: left = lock_left(1, rr_left, rr_llr_owed);
        H_ISSUE: begin
          if (u_dut.job_sent_q) begin
            left = rr_left + 1 + track_idle(max_of(0, tx_left - rr_left - 1));
          end else begin
            left = issue_left(rr_left, rr_llr_owed, tx_left);
          end
        end
        H_DRAIN: left = tx_left + 1 + head_lone + track_idle(0);
        H_FAILED: begin
          head_cost = int'(head_lone != 0 && u_dut.stream_active_q) + 1 + head_lone;
          left      = head_cost + track_idle(max_of(0, tx_left - head_cost));
        end
        default: left = 1 + track_idle(max_of(0, tx_left - 1));
      endcase
    end else begin
      // The tracked job is the head
      case (u_dut.state_q)
        H_IDLE:   left = track_idle(tx_left);
        H_PREP:   left = 2;
        H_LOCK:   left = 1;
        H_DRAIN:  left = tx_left;
        H_FAILED: left = int'(track_lone != 0 && u_dut.stream_active_q);
        default:  left = 0;
      endcase
    end
  end

  fv_wait_left: assert property (@(posedge clk)
    !rst_n || !tracked_q || issued_q || int'(waited_q) + left < BOUND);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // The tracked job is issued behind an earlier job, as a failed job with a
  // good copy, and with a later job queued
  c_track_behind: cover property (@(posedge clk) rst_n && track_issue && behind_q);

  c_track_lone: cover property (@(posedge clk) rst_n && track_issue && u_dut.state_q == H_FAILED
                                && core_job.copy_ok);

  c_track_ahead: cover property (@(posedge clk) rst_n && track_issue && in_queue_q > count_t'(1));

endmodule
