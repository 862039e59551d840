// =============================================================================
// spb_offload_abort.sv : Offload abort routing and the LLR port
// =============================================================================

// A software abort reaches a queued job as a mark, a job in the core by its
// sequence number, and the running stream as an abort beat that ends it on
// the LLR port. A read error ends the stream the same way. The LLR port also
// carries the lone abort beat of a failed job with a good copy.
module spb_offload_abort
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job counts and the head job
  input logic                   job_push,
  input logic                   core_job_valid,
  input logic                   core_job_ready,
  input logic                   res_taken,
  input logic       [SEQ_W-1:0] head_seq,
  input logic                   head_marked,
  input logic                   head_failed,
  input logic                   lone,
  input spb_cause_e             lone_cause,

  // Running stream
  input  logic             stream_start,
  input  logic             stream_active,
  input  logic             stream_enc,
  input  logic [SEQ_W-1:0] stream_seq,
  input  logic             read_err_now,
  output logic             aborted,

  // Software aborts by sequence number
  input  logic             abort_valid,
  input  logic [SEQ_W-1:0] abort_seq,
  input  logic             abort_failed,
  output logic             mark_valid,
  output logic             core_abort_valid,
  output logic [SEQ_W-1:0] core_abort_seq,

  // Stream sources: information bytes, or LLRs from rate recovery
  input  logic                                in_valid,
  input  logic [      AXIS_DW-1:0]            in_data,
  input  logic                                in_last,
  input  logic                                in_err,
  output logic                                enc_ready,
  output logic                                enc_end,
  input  logic                                rr_llr_valid,
  output logic                                rr_llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data,
  input  logic                                rr_llr_last,

  // LLR port of the decoder core
  output logic                                      core_llr_valid,
  input  logic                                      core_llr_ready,
  output logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  output logic                                      core_llr_last,
  output logic                                      core_llr_abort,
  output spb_cause_e                                core_llr_cause
);

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_beat_t;

  // ---------------------------------------------------------------------------
  // Job position
  // ---------------------------------------------------------------------------
  // Jobs res_seq to issue_seq - 1 are in the core, issue_seq to accept_seq - 1
  // in the queue; older jobs have their final status.
  logic [SEQ_W-1:0] res_seq_q;
  logic [SEQ_W-1:0] issue_seq_q;
  logic [SEQ_W-1:0] accept_seq_q;
  logic [SEQ_W-1:0] age;
  logic             in_core;
  logic             in_queue;
  logic             to_core;
  logic             sw_stream;
  logic             rd_abort;
  logic             core_abort_q;
  logic [SEQ_W-1:0] core_abort_seq_q;
  logic             failed_named;
  logic             start_hit;
  logic             core_job_fire;
  logic             aborted_q;
  logic             stream_abort;
  spb_cause_e       llr_cause_q;

  assign core_job_fire = core_job_valid && core_job_ready;

  assign age      = abort_seq - res_seq_q;
  assign in_core  = age < issue_seq_q - res_seq_q;
  assign in_queue = !in_core && age < accept_seq_q - res_seq_q;
  assign to_core  = abort_valid && (in_core || (in_queue && core_job_fire && abort_seq == head_seq));
  assign sw_stream = to_core && stream_active && abort_seq == stream_seq && !aborted_q && !stream_start;
  assign start_hit = to_core && stream_start && abort_seq == head_seq;
  assign rd_abort  = read_err_now && !aborted_q && !sw_stream;

  // A job that failed a check here has its final status, so an abort of it is
  // not passed on to the core, which would turn it into SW_ABORT.
  assign failed_named = in_core ? abort_failed : head_failed;

  assign mark_valid = abort_valid && in_queue && !to_core;

  // Software aborts of jobs in the core reach it by sequence number; a stream
  // ends with an abort beat that carries the first cause.
  assign stream_abort = sw_stream || rd_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_seq_q    <= '0;
      issue_seq_q  <= '0;
      accept_seq_q <= '0;
      core_abort_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else begin
      if (res_taken) begin
        res_seq_q <= res_seq_q + SEQ_W'(1'b1);
      end
      if (core_job_fire) begin
        issue_seq_q <= issue_seq_q + SEQ_W'(1'b1);
      end
      if (job_push) begin
        accept_seq_q <= accept_seq_q + SEQ_W'(1'b1);
      end
      core_abort_q <= to_core && !failed_named;
      if (stream_start) begin
        aborted_q <= start_hit || head_marked;
      end else if (stream_abort) begin
        aborted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (to_core) begin
      core_abort_seq_q <= abort_seq;
    end
    if (stream_start || sw_stream) begin
      llr_cause_q <= CAUSE_SW_ABORT;
    end else if (rd_abort) begin
      llr_cause_q <= CAUSE_AXI_READ;
    end
  end

  assign core_abort_valid = core_abort_q;
  assign core_abort_seq   = core_abort_seq_q;
  assign aborted          = aborted_q;

  // ---------------------------------------------------------------------------
  // Stream to the core
  // ---------------------------------------------------------------------------
  // Encode streams come straight from the input; a beat with an error response
  // is never passed on. An abort ends the stream with an abort beat once the
  // beat on the port has been taken.
  logic       src_valid;
  llr_beat_t  src_data;
  logic       src_last;
  logic       src_bad;
  logic       src_ready;
  logic       src_fire;
  logic       llr_last_sent_q;
  logic       llr_abort_pend_q;
  logic       llr_drop_q;
  logic       llr_hold_q;
  logic       send_abort;
  logic       core_llr_fire;
  logic       llr_src_ended;
  logic       src_ended_q;

  assign src_valid = stream_enc ? stream_active && in_valid : rr_llr_valid;
  assign src_data  = stream_enc ? llr_beat_t'(in_data) : rr_llr_data;
  assign src_last  = stream_enc ? in_last : rr_llr_last;
  assign src_bad   = stream_enc && in_err;

  assign send_abort     = llr_abort_pend_q && !llr_hold_q;
  assign core_llr_valid = lone || send_abort
                       || (src_valid && !src_bad && !llr_drop_q && (!llr_abort_pend_q || llr_hold_q));
  assign core_llr_data  = (lone || send_abort) ? llr_beat_t'('0) : src_data;
  assign core_llr_last  = lone || send_abort || src_last;
  assign core_llr_abort = lone || send_abort;
  assign core_llr_cause = lone ? lone_cause : llr_cause_q;
  assign core_llr_fire  = core_llr_valid && core_llr_ready && !lone;
  assign src_ready      = llr_drop_q || src_bad || (core_llr_ready && !send_abort && !lone);
  assign src_fire       = src_valid && src_ready;
  assign rr_llr_ready   = !stream_enc && src_ready;
  assign enc_ready      = src_ready;
  assign enc_end        = stream_enc && src_fire && src_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_last_sent_q  <= 1'b0;
      llr_abort_pend_q <= 1'b0;
      llr_drop_q       <= 1'b0;
      llr_hold_q       <= 1'b0;
    end else begin
      llr_hold_q <= core_llr_valid && !core_llr_ready && !send_abort;
      if (stream_start) begin
        llr_last_sent_q  <= 1'b0;
        llr_abort_pend_q <= start_hit || head_marked;
        llr_drop_q       <= 1'b0;
      end else begin
        if (core_llr_fire && core_llr_last) begin
          llr_last_sent_q <= 1'b1;
        end
        if (send_abort && core_llr_ready) begin
          llr_abort_pend_q <= 1'b0;
          llr_drop_q       <= !llr_src_ended;
        end else if (stream_abort && !llr_last_sent_q && !(core_llr_fire && core_llr_last)) begin
          llr_abort_pend_q <= 1'b1;
        end else if (core_llr_fire && core_llr_last) begin
          llr_abort_pend_q <= 1'b0;
        end
        if (llr_drop_q && src_fire && src_last) begin
          llr_drop_q <= 1'b0;
        end
      end
    end
  end

  // The source stream can end while an abort beat waits, for example when the
  // last input beat carried an error and was dropped.
  assign llr_src_ended = src_ended_q || (src_fire && src_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_ended_q <= 1'b0;
    end else if (stream_start) begin
      src_ended_q <= 1'b0;
    end else if (src_fire && src_last) begin
      src_ended_q <= 1'b1;
    end
  end

endmodule
