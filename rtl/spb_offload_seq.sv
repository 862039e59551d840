// =============================================================================
// spb_offload_seq.sv : Offload job queue, streams and abort routing
// =============================================================================

// Jobs leave the queue in acceptance order after their length check. A good
// decode job locks its HARQ process, enters the core, and then streams its
// LLRs and its old buffer through rate recovery while the combined buffer is
// written back; an encode job streams its information bytes. One stream runs
// at a time, and the next can start while the write-back response of the one
// before is awaited, unless both name one HARQ process.
module spb_offload_seq
  import spb_pkg::*;
#(
  parameter int JOB_DEPTH   = 4,
  parameter int TRACK_DEPTH = NUM_FRAMES,
  parameter int LEN_W       = 16,
  parameter int ERASED_W    = 6
) (
  input logic clk,
  input logic rst_n,

  // Accepted jobs
  output logic              job_room,
  input  logic              job_push,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_derived,
  input  spb_desc_t         job_desc,

  // HARQ process locks
  output logic              lock_req,
  output logic [HARQ_W-1:0] lock_proc,
  output logic [SLOT_W-1:0] lock_slot,
  output logic [ GEN_W-1:0] lock_gen,
  output logic              lock_new_data,
  input  logic              lock_grant,
  input  logic              lock_erase,
  output logic              wb_begin,
  output logic [HARQ_W-1:0] wb_proc,
  output logic              rel_valid,
  output logic [HARQ_W-1:0] rel_proc,
  output logic              rel_ok,

  // Input stream (LLRs or information bytes)
  output logic               in_cmd_valid,
  input  logic               in_cmd_ready,
  output logic [ AXI_AW-1:0] in_cmd_addr,
  output logic [  LEN_W-1:0] in_cmd_len,
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [AXIS_DW-1:0] in_data,
  input  logic               in_last,
  input  logic               in_err,

  // Old HARQ buffer
  output logic               old_cmd_valid,
  input  logic               old_cmd_ready,
  output logic [ AXI_AW-1:0] old_cmd_addr,
  output logic [  LEN_W-1:0] old_cmd_len,
  input  logic               old_valid,
  output logic               old_ready,
  input  logic [AXIS_DW-1:0] old_data,
  input  logic               old_err,

  // HARQ write-back
  output logic               wb_cmd_valid,
  input  logic               wb_cmd_ready,
  output logic [ AXI_AW-1:0] wb_cmd_addr,
  output logic [  LEN_W-1:0] wb_cmd_len,
  output logic               wb_valid,
  input  logic               wb_ready,
  output logic [AXIS_DW-1:0] wb_data,
  input  logic               wb_done,
  input  logic               wb_err,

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
  output logic                                rr_old_valid,
  input  logic                                rr_old_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_old_data,
  input  logic                                rr_llr_valid,
  output logic                                rr_llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data,
  input  logic                                rr_llr_last,
  input  logic                                rr_wb_valid,
  output logic                                rr_wb_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_wb_data,
  input  logic                                rr_wb_last,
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

  // Stream outcomes for the result path
  output logic                   track_valid,
  output logic       [SEQ_W-1:0] track_seq,
  output spb_cause_e             track_cause,
  input  logic                   track_pop,
  output logic                   stream_active,
  output logic       [SEQ_W-1:0] stream_seq,

  // Results taken, their HARQ erasure, and software aborts by sequence number
  input  logic                res_taken,
  input  logic [ERASED_W-1:0] res_seq,
  output logic                res_erased,
  input  logic                abort_valid,
  input  logic [   SEQ_W-1:0] abort_seq,

  // Data errors
  output logic              data_error,
  output logic              data_error_write,
  output logic [RING_W-1:0] data_error_ring
);

  // ---------------------------------------------------------------------------
  // Job queue and length check
  // ---------------------------------------------------------------------------
  logic                           stream_start;
  spb_job_t                       head_job;
  spb_prof_hdr_t                  head_hdr;
  spb_prof_derived_t              head_derived;
  logic              [ AXI_AW-1:0] head_in_addr;
  logic              [  LEN_W-1:0] head_length;
  logic              [ AXI_AW-1:0] head_harq_addr;
  logic              [LLR_CNT_W-1:0] head_code;
  logic                           head_erase;
  logic                           head_marked;
  logic                           head_failed;
  logic                           lone;
  spb_cause_e                     lone_cause;
  logic                           track_room;
  logic                           mark_valid;
  logic                           abort_failed;
  logic                           stream_enc;
  logic                           run_active;
  logic              [SEQ_W-1:0]  run_seq;
  logic                           pend_valid;
  logic              [SEQ_W-1:0]  pend_seq;
  logic                           aborted;
  logic                           read_err_now;
  logic                           enc_ready;
  logic                           enc_end;

  spb_offload_queue #(
    .JOB_DEPTH(JOB_DEPTH),
    .LEN_W    (LEN_W),
    .ERASED_W (ERASED_W)
  ) u_queue (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_room        (job_room),
    .job_push        (job_push),
    .job             (job),
    .job_hdr         (job_hdr),
    .job_derived     (job_derived),
    .job_desc        (job_desc),
    .lock_req        (lock_req),
    .lock_proc       (lock_proc),
    .lock_slot       (lock_slot),
    .lock_gen        (lock_gen),
    .lock_new_data   (lock_new_data),
    .lock_grant      (lock_grant),
    .lock_erase      (lock_erase),
    .core_job_valid  (core_job_valid),
    .core_job_ready  (core_job_ready),
    .core_job        (core_job),
    .core_job_hdr    (core_job_hdr),
    .core_job_derived(core_job_derived),
    .core_llr_ready  (core_llr_ready),
    .stream_busy     (run_active),
    .track_room      (track_room),
    .stream_start    (stream_start),
    .head_job        (head_job),
    .head_hdr        (head_hdr),
    .head_derived    (head_derived),
    .head_in_addr    (head_in_addr),
    .head_length     (head_length),
    .head_harq_addr  (head_harq_addr),
    .head_code       (head_code),
    .head_erase      (head_erase),
    .head_marked     (head_marked),
    .head_failed     (head_failed),
    .lone            (lone),
    .lone_cause      (lone_cause),
    .mark_valid      (mark_valid),
    .abort_seq       (abort_seq),
    .abort_failed    (abort_failed),
    .res_seq         (res_seq),
    .res_erased      (res_erased)
  );

  // ---------------------------------------------------------------------------
  // Stream and write-back
  // ---------------------------------------------------------------------------
  spb_offload_stream #(
    .TRACK_DEPTH(TRACK_DEPTH),
    .LEN_W      (LEN_W)
  ) u_stream (
    .clk                 (clk),
    .rst_n               (rst_n),
    .stream_start        (stream_start),
    .head_job            (head_job),
    .head_hdr            (head_hdr),
    .head_derived        (head_derived),
    .head_in_addr        (head_in_addr),
    .head_length         (head_length),
    .head_harq_addr      (head_harq_addr),
    .head_code           (head_code),
    .head_erase          (head_erase),
    .stream_active       (run_active),
    .stream_enc          (stream_enc),
    .stream_seq          (run_seq),
    .aborted             (aborted),
    .enc_ready           (enc_ready),
    .enc_end             (enc_end),
    .read_err_now        (read_err_now),
    .abort_valid         (abort_valid),
    .abort_seq           (abort_seq),
    .wb_begin            (wb_begin),
    .wb_proc             (wb_proc),
    .rel_valid           (rel_valid),
    .rel_proc            (rel_proc),
    .rel_ok              (rel_ok),
    .in_cmd_valid        (in_cmd_valid),
    .in_cmd_ready        (in_cmd_ready),
    .in_cmd_addr         (in_cmd_addr),
    .in_cmd_len          (in_cmd_len),
    .in_valid            (in_valid),
    .in_ready            (in_ready),
    .in_data             (in_data),
    .in_last             (in_last),
    .in_err              (in_err),
    .old_cmd_valid       (old_cmd_valid),
    .old_cmd_ready       (old_cmd_ready),
    .old_cmd_addr        (old_cmd_addr),
    .old_cmd_len         (old_cmd_len),
    .old_valid           (old_valid),
    .old_ready           (old_ready),
    .old_data            (old_data),
    .old_err             (old_err),
    .wb_cmd_valid        (wb_cmd_valid),
    .wb_cmd_ready        (wb_cmd_ready),
    .wb_cmd_addr         (wb_cmd_addr),
    .wb_cmd_len          (wb_cmd_len),
    .wb_valid            (wb_valid),
    .wb_ready            (wb_ready),
    .wb_data             (wb_data),
    .wb_done             (wb_done),
    .wb_err              (wb_err),
    .rr_job_valid        (rr_job_valid),
    .rr_job_ready        (rr_job_ready),
    .rr_job_n            (rr_job_n),
    .rr_job_m            (rr_job_m),
    .rr_job_k            (rr_job_k),
    .rr_job_punct        (rr_job_punct),
    .rr_job_llrs         (rr_job_llrs),
    .rr_job_new_data     (rr_job_new_data),
    .rr_job_erase        (rr_job_erase),
    .rr_tx_valid         (rr_tx_valid),
    .rr_tx_ready         (rr_tx_ready),
    .rr_tx_data          (rr_tx_data),
    .rr_tx_last          (rr_tx_last),
    .rr_old_valid        (rr_old_valid),
    .rr_old_ready        (rr_old_ready),
    .rr_old_data         (rr_old_data),
    .rr_wb_valid         (rr_wb_valid),
    .rr_wb_ready         (rr_wb_ready),
    .rr_wb_data          (rr_wb_data),
    .rr_wb_last          (rr_wb_last),
    .rr_done_valid       (rr_done_valid),
    .rr_done_ready       (rr_done_ready),
    .rr_done_length_error(rr_done_length_error),
    .track_room          (track_room),
    .pend_valid          (pend_valid),
    .pend_seq            (pend_seq),
    .track_valid         (track_valid),
    .track_seq           (track_seq),
    .track_cause         (track_cause),
    .track_pop           (track_pop),
    .data_error          (data_error),
    .data_error_write    (data_error_write),
    .data_error_ring     (data_error_ring)
  );

  // The oldest outcome still owed, which the result path waits for
  assign stream_active = pend_valid || run_active;
  assign stream_seq    = pend_valid ? pend_seq : run_seq;

  // ---------------------------------------------------------------------------
  // Abort routing and the LLR port
  // ---------------------------------------------------------------------------
  spb_offload_abort u_abort (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_push        (job_push),
    .core_job_valid  (core_job_valid),
    .core_job_ready  (core_job_ready),
    .res_taken       (res_taken),
    .head_seq        (head_job.seq),
    .head_marked     (head_marked),
    .head_failed     (head_failed),
    .lone            (lone),
    .lone_cause      (lone_cause),
    .stream_start    (stream_start),
    .stream_active   (run_active),
    .stream_enc      (stream_enc),
    .stream_seq      (run_seq),
    .read_err_now    (read_err_now),
    .aborted         (aborted),
    .abort_valid     (abort_valid),
    .abort_seq       (abort_seq),
    .abort_failed    (abort_failed),
    .mark_valid      (mark_valid),
    .core_abort_valid(core_abort_valid),
    .core_abort_seq  (core_abort_seq),
    .in_valid        (in_valid),
    .in_data         (in_data),
    .in_last         (in_last),
    .in_err          (in_err),
    .enc_ready       (enc_ready),
    .enc_end         (enc_end),
    .rr_llr_valid    (rr_llr_valid),
    .rr_llr_ready    (rr_llr_ready),
    .rr_llr_data     (rr_llr_data),
    .rr_llr_last     (rr_llr_last),
    .core_llr_valid  (core_llr_valid),
    .core_llr_ready  (core_llr_ready),
    .core_llr_data   (core_llr_data),
    .core_llr_last   (core_llr_last),
    .core_llr_abort  (core_llr_abort),
    .core_llr_cause  (core_llr_cause)
  );

endmodule
