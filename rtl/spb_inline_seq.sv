// =============================================================================
// spb_inline_seq.sv : Inline job queue, issue and abort routing
// =============================================================================

// Jobs leave in acceptance order. A good job locks its HARQ process, goes to
// the core and then streams its burst through rate recovery; one stream runs
// at a time. A job that failed here drains its committed burst, if any, and
// sends the core a stream of one abort beat with its cause unless its copy is
// bad. An abort names the oldest job whose result the core has not handed over.
module spb_inline_seq
  import spb_pkg::*;
#(
  parameter int JOB_DEPTH = 2,
  parameter int ERASED_W  = 6
) (
  input logic clk,
  input logic rst_n,

  // Jobs from the burst front end
  input  logic                              fe_job_valid,
  output logic                              fe_job_ready,
  input  spb_job_t                          fe_job,
  input  spb_prof_hdr_t                     fe_job_hdr,
  input  spb_prof_derived_t                 fe_job_derived,
  input  logic              [LLR_CNT_W-1:0] fe_job_llrs,
  input  logic                              fe_job_fail,
  input  spb_cause_e                        fe_job_cause,
  input  logic                              fe_job_has_data,
  input  logic                              fe_busy,
  input  logic              [    SEQ_W-1:0] fe_next_seq,
  output logic                              fe_abort,

  // Burst data
  input  logic               buf_valid,
  output logic               buf_ready,
  input  logic [AXIS_DW-1:0] buf_data,
  output logic               buf_last,

  // HARQ stream job
  output logic                 sj_valid,
  input  logic                 sj_ready,
  output logic [   HARQ_W-1:0] sj_proc,
  output logic [   SLOT_W-1:0] sj_slot,
  output logic [    GEN_W-1:0] sj_gen,
  output logic                 sj_new_data,
  output logic [LLR_CNT_W-1:0] sj_llrs,
  input  logic                 sj_erase,
  output logic                 sj_abort,
  output logic                 sj_end,
  input  logic                 sj_busy,

  // Rate recovery
  output logic                                rr_job_valid,
  input  logic                                rr_job_ready,
  output logic [        COL_W-1:0]            rr_job_n,
  output logic [    FIELD_M_W-1:0]            rr_job_m,
  output logic [        COL_W-1:0]            rr_job_k,
  output logic [        COL_W-1:0]            rr_job_punct,
  output logic [    LLR_CNT_W-1:0]            rr_job_llrs,
  output logic                                rr_job_new_data,
  output logic                                rr_job_erase,
  output logic                                rr_tx_valid,
  input  logic                                rr_tx_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_tx_data,
  output logic                                rr_tx_last,
  input  logic                                rr_llr_valid,
  output logic                                rr_llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data,
  input  logic                                rr_llr_last,
  input  logic                                rr_done_valid,
  output logic                                rr_done_ready,
  input  logic                                rr_done_length_error,

  // Decoder core
  output logic                                             core_job_valid,
  input  logic                                             core_job_ready,
  output spb_job_t                                         core_job,
  output spb_prof_hdr_t                                    core_job_hdr,
  output spb_prof_derived_t                                core_job_derived,
  output logic                                             core_llr_valid,
  input  logic                                             core_llr_ready,
  output logic              [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  output logic                                             core_llr_last,
  output logic                                             core_llr_abort,
  output spb_cause_e                                       core_llr_cause,
  output logic                                             core_abort_valid,
  output logic              [        SEQ_W-1:0]            core_abort_seq,

  // Results taken by the packet stage, and their HARQ erasure
  input  logic                res_taken,
  input  logic [ERASED_W-1:0] res_seq,
  output logic                res_erased,

  // Software abort
  input logic abort_valid
);

  localparam int QW = $clog2(JOB_DEPTH);
  localparam int BYTE_W = $clog2(LLRS_PER_BEAT);
  localparam int BEAT_W = LLR_CNT_W - BYTE_W;

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = 4'd8;

  typedef logic [LLR_CNT_W-1:0] count_t;
  typedef logic [BEAT_W-1:0] beat_idx_t;
  typedef logic [QW-1:0] qptr_t;
  typedef logic [QW:0] qcount_t;
  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_beat_t;

  typedef struct packed {
    spb_job_t              job;
    spb_prof_hdr_t         hdr;
    spb_prof_derived_t     derived;
    logic [LLR_CNT_W-1:0]  llrs;
    logic                  fail;
    spb_cause_e            cause;
    logic                  has_data;
  } entry_t;

  typedef enum logic [2:0] {
    H_IDLE,
    H_PREP,
    H_LOCK,
    H_ISSUE,
    H_DRAIN,
    H_FAILED,
    H_LONE
  } head_state_e;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  entry_t [JOB_DEPTH-1:0] queue_q;
  qptr_t                  q_rd_q;
  qptr_t                  q_wr_q;
  qcount_t                q_count_q;
  entry_t                 head;
  entry_t                 incoming;
  logic                   q_push;
  logic                   q_pop;
  logic                   head_valid;
  logic                   mark_head;
  logic                   mark_incoming;

  assign fe_job_ready = q_count_q != qcount_t'(JOB_DEPTH);
  assign q_push       = fe_job_valid && fe_job_ready;
  assign head_valid   = q_count_q != '0;
  assign head         = queue_q[q_rd_q];

  always_comb begin
    incoming          = '0;
    incoming.job      = fe_job;
    incoming.hdr      = fe_job_hdr;
    incoming.derived  = fe_job_derived;
    incoming.llrs     = fe_job_llrs;
    incoming.fail     = fe_job_fail;
    incoming.cause    = fe_job_cause;
    incoming.has_data = fe_job_has_data;
    if (mark_incoming && !fe_job_fail) begin
      incoming.fail  = 1'b1;
      incoming.cause = CAUSE_SW_ABORT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd_q    <= '0;
      q_wr_q    <= '0;
      q_count_q <= '0;
    end else begin
      if (q_push) begin
        q_wr_q <= q_wr_q + qptr_t'(1);
      end
      if (q_pop) begin
        q_rd_q <= q_rd_q + qptr_t'(1);
      end
      q_count_q <= q_count_q + qcount_t'(q_push) - qcount_t'(q_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (q_push) begin
      queue_q[q_wr_q] <= incoming;
    end
    if (mark_head && !head.fail) begin
      queue_q[q_rd_q].fail  <= 1'b1;
      queue_q[q_rd_q].cause <= CAUSE_SW_ABORT;
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  head_state_e state_q;
  logic        stream_active_q;
  logic        erase_q;
  logic        job_sent_q;
  logic        rr_sent_q;
  count_t      code_llrs_q;
  logic        core_job_fire;
  logic        rr_job_fire;
  logic        stream_start;
  logic        tx_done;
  logic        tx_active_q;
  logic        drain_load;

  assign core_job_fire = core_job_valid && core_job_ready;
  assign rr_job_fire   = rr_job_valid && rr_job_ready;
  assign stream_start  = state_q == H_ISSUE && core_job_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= H_IDLE;
      job_sent_q <= 1'b0;
      rr_sent_q  <= 1'b0;
    end else begin
      case (state_q)
        H_IDLE: begin
          if (head_valid && head.fail && !head.has_data) begin
            state_q <= H_FAILED;
          end else if (drain_load) begin
            state_q <= H_DRAIN;
          end else if (head_valid && !head.fail && !sj_busy) begin
            state_q <= H_PREP;
          end
        end
        H_PREP: begin
          state_q <= H_LOCK;
        end
        H_LOCK: begin
          if (sj_valid && sj_ready) begin
            state_q    <= H_ISSUE;
            job_sent_q <= 1'b0;
            rr_sent_q  <= 1'b0;
          end
        end
        H_ISSUE: begin
          job_sent_q <= job_sent_q || core_job_fire;
          rr_sent_q  <= rr_sent_q || rr_job_fire;
          if ((job_sent_q || core_job_fire) && (rr_sent_q || rr_job_fire)) begin
            state_q <= H_IDLE;
          end
        end
        H_DRAIN: begin
          if (tx_done) begin
            state_q <= H_FAILED;
          end
        end
        H_FAILED: begin
          if (core_job_fire) begin
            state_q <= head.job.copy_ok ? H_LONE : H_IDLE;
          end
        end
        H_LONE: begin
          if (core_llr_ready) begin
            state_q <= H_IDLE;
          end
        end
        default: begin
          state_q <= H_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == H_IDLE) begin
      code_llrs_q <= head.hdr.m == FIELD_GF256 ? count_t'(head.hdr.n) << 3
                                               : (count_t'(head.hdr.n) << 2) + (count_t'(head.hdr.n) << 1);
    end
    if (sj_valid && sj_ready) begin
      erase_q <= sj_erase;
    end
  end

  assign q_pop = (state_q == H_ISSUE && (job_sent_q || core_job_fire) && (rr_sent_q || rr_job_fire))
              || (state_q == H_FAILED && core_job_fire && !head.job.copy_ok)
              || (state_q == H_LONE && core_llr_ready);

  assign sj_valid    = state_q == H_LOCK;
  assign sj_proc     = head.job.harq;
  assign sj_slot     = head.job.slot;
  assign sj_gen      = head.job.gen;
  assign sj_new_data = head.job.new_data;
  assign sj_llrs     = code_llrs_q;

  // A failed job with a good copy waits for the stream before it, since its
  // abort beat follows that stream on the LLR port.
  assign core_job_valid   = (state_q == H_ISSUE && !job_sent_q)
                         || (state_q == H_FAILED && (!head.job.copy_ok || !stream_active_q));
  assign core_job         = head.job;
  assign core_job_hdr     = head.hdr;
  assign core_job_derived = head.derived;

  // The combined stream of a job starts only after its core handshake
  assign rr_job_valid    = state_q == H_ISSUE && job_sent_q && !rr_sent_q;
  assign rr_job_n        = head.hdr.n;
  assign rr_job_m        = head.hdr.m;
  assign rr_job_k        = head.derived.k;
  assign rr_job_punct    = head.hdr.punct[head.job.rv];
  assign rr_job_llrs     = head.llrs;
  assign rr_job_new_data = head.job.new_data;
  assign rr_job_erase    = erase_q;

  // ---------------------------------------------------------------------------
  // Burst readout
  // ---------------------------------------------------------------------------
  logic      tx_drain_q;
  beat_idx_t tx_count_q;
  beat_idx_t tx_final_q;
  logic      tx_final;
  logic      buf_fire;
  logic      tx_load;

  // A failed job drains its burst once the burst before it has been read.
  assign drain_load  = state_q == H_IDLE && head_valid && head.fail && head.has_data && !tx_active_q;
  assign tx_load     = (state_q == H_LOCK && sj_valid && sj_ready) || drain_load;
  assign tx_final    = tx_count_q == tx_final_q;
  assign buf_ready   = tx_active_q && (tx_drain_q || rr_tx_ready);
  assign buf_fire    = buf_valid && buf_ready;
  assign buf_last    = tx_final;
  assign rr_tx_valid = tx_active_q && !tx_drain_q && buf_valid;
  assign rr_tx_data  = llr_beat_t'(buf_data);
  assign rr_tx_last  = tx_final;
  assign tx_done     = buf_fire && tx_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active_q <= 1'b0;
      tx_drain_q  <= 1'b0;
      tx_count_q  <= '0;
    end else if (tx_load) begin
      tx_active_q <= 1'b1;
      tx_drain_q  <= drain_load;
      tx_count_q  <= '0;
    end else if (buf_fire) begin
      tx_count_q <= tx_count_q + beat_idx_t'(1);
      if (tx_final) begin
        tx_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_load) begin
      tx_final_q <= beat_idx_t'((head.llrs - count_t'(1)) >> BYTE_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream to the core
  // ---------------------------------------------------------------------------
  // An abort ends the stream with an abort beat once the beat on the port has
  // been taken, and the rest of the combined stream is dropped.
  logic [SEQ_W-1:0] stream_seq_q;
  logic             stream_abort;
  logic             llr_last_sent_q;
  logic             llr_abort_pend_q;
  logic             llr_drop_q;
  logic             llr_hold_q;
  logic             send_abort;
  logic             core_llr_fire;
  logic             rr_llr_fire;

  logic lone;

  assign lone           = state_q == H_LONE;
  assign send_abort     = llr_abort_pend_q && !llr_hold_q;
  assign core_llr_valid = lone || send_abort || (rr_llr_valid && !llr_drop_q && !llr_abort_pend_q)
                       || (rr_llr_valid && llr_hold_q);
  assign core_llr_data  = (lone || send_abort) ? llr_beat_t'('0) : rr_llr_data;
  assign core_llr_last  = lone || send_abort || rr_llr_last;
  assign core_llr_abort = lone || send_abort;
  assign core_llr_cause = lone ? head.cause : CAUSE_SW_ABORT;
  assign core_llr_fire  = core_llr_valid && core_llr_ready && !lone;
  assign rr_llr_ready   = llr_drop_q || (core_llr_ready && !send_abort && !lone);
  assign rr_llr_fire    = rr_llr_valid && rr_llr_ready;
  assign rr_done_ready  = 1'b1;
  assign sj_end         = rr_done_valid;
  assign sj_abort       = stream_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q  <= 1'b0;
      llr_last_sent_q  <= 1'b0;
      llr_abort_pend_q <= 1'b0;
      llr_drop_q       <= 1'b0;
      llr_hold_q       <= 1'b0;
    end else begin
      if (stream_start) begin
        stream_active_q <= 1'b1;
      end else if (stream_active_q && !sj_busy) begin
        stream_active_q <= 1'b0;
      end

      llr_hold_q <= core_llr_valid && !core_llr_ready && !send_abort;

      if (stream_start) begin
        llr_last_sent_q  <= 1'b0;
        llr_abort_pend_q <= 1'b0;
        llr_drop_q       <= 1'b0;
      end else begin
        if (core_llr_fire && core_llr_last) begin
          llr_last_sent_q <= 1'b1;
        end
        if (send_abort && core_llr_ready) begin
          llr_abort_pend_q <= 1'b0;
          llr_drop_q       <= 1'b1;
        end else if (stream_abort && !llr_last_sent_q && !(core_llr_fire && core_llr_last)) begin
          llr_abort_pend_q <= 1'b1;
        end else if (core_llr_fire && core_llr_last) begin
          llr_abort_pend_q <= 1'b0;
        end
        if (llr_drop_q && rr_llr_fire && rr_llr_last) begin
          llr_drop_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      stream_seq_q <= head.job.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Abort routing
  // ---------------------------------------------------------------------------
  // Jobs res_seq to issue_seq - 1 are in the core. The target is res_seq; a job
  // handed to the core in the abort cycle is reached through the core.
  logic [SEQ_W-1:0] res_seq_q;
  logic [SEQ_W-1:0] issue_seq_q;
  logic             fe_abort_pend_q;
  logic             any_job;
  logic             in_core;
  logic             at_head;
  logic             to_core;
  logic             core_abort_q;
  logic             failed_named;
  logic [SEQ_W-1:0] core_abort_seq_q;
  logic             stream_abort_q;
  logic             length_abort;

  logic [(1 << ERASED_W)-1:0] failed_q;

  // Rate recovery repeats the length check; bursts reach it only after theirs,
  // so a correct burst never triggers it. The buffer is then invalidated.
  assign length_abort = rr_done_valid && rr_done_length_error;

  assign any_job       = res_seq_q != fe_next_seq;
  assign in_core       = res_seq_q != issue_seq_q;
  assign at_head       = !in_core && head_valid;
  assign to_core       = abort_valid && any_job && (in_core || (at_head && core_job_fire));
  assign mark_head     = abort_valid && any_job && at_head && !core_job_fire;
  assign mark_incoming = (abort_valid && any_job && !in_core && !head_valid && fe_busy && q_push)
                      || (fe_abort_pend_q && q_push);
  assign fe_abort      = abort_valid && any_job && !in_core && !head_valid && fe_busy && !fe_job_valid;

  // A job that failed a check here has its final status, so an abort of it is
  // not passed on to the core, which would turn it into SW_ABORT.
  assign failed_named = in_core ? failed_q[res_seq_q[ERASED_W-1:0]] : state_q == H_FAILED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_seq_q       <= '0;
      issue_seq_q     <= '0;
      fe_abort_pend_q <= 1'b0;
      core_abort_q    <= 1'b0;
      stream_abort_q  <= 1'b0;
    end else begin
      if (res_taken) begin
        res_seq_q <= res_seq_q + SEQ_W'(1'b1);
      end
      if (core_job_fire) begin
        issue_seq_q <= issue_seq_q + SEQ_W'(1'b1);
      end
      if (q_push) begin
        fe_abort_pend_q <= 1'b0;
      end else if (abort_valid && any_job && !in_core && !head_valid && fe_job_valid) begin
        fe_abort_pend_q <= 1'b1;
      end
      core_abort_q   <= (to_core && !failed_named) || (stream_start && head.fail);
      stream_abort_q <= (to_core && in_core && stream_active_q && stream_seq_q == res_seq_q)
                     || (stream_start && (head.fail || (to_core && !in_core))) || length_abort;
    end
  end

  // A head marked before its issue is aborted as it enters the core. No other
  // job can be in the core then, so the two sources never meet.
  always_ff @(posedge clk) begin
    if (to_core || stream_start) begin
      core_abort_seq_q <= (to_core && in_core) ? res_seq_q : head.job.seq;
    end
  end

  assign stream_abort     = stream_abort_q;
  assign core_abort_valid = core_abort_q;
  assign core_abort_seq   = core_abort_seq_q;

  // ---------------------------------------------------------------------------
  // HARQ erasure and check failures by job
  // ---------------------------------------------------------------------------
  // Jobs between issue and packet are far fewer than 64, so the low sequence
  // bits name one job.
  logic [(1 << ERASED_W)-1:0] erased_q;

  always_ff @(posedge clk) begin
    if (core_job_fire) begin
      erased_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_ISSUE && erase_q;
      failed_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_FAILED;
    end
  end

  assign res_erased = erased_q[res_seq];

endmodule
