// =============================================================================
// spb_inline_io.sv : Inline bursts, HARQ buffers and output packets
// =============================================================================

module spb_inline_io
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic enable,

  // Burst input
  input  logic [    AXIS_DW-1:0] axis_in_tdata,
  input  logic [AXIS_USER_W-1:0] axis_in_tuser,
  input  logic                   axis_in_tlast,
  input  logic                   axis_in_tvalid,
  output logic                   axis_in_tready,

  // Packet output
  output logic [AXIS_DW-1:0] axis_out_tdata,
  output logic               axis_out_tlast,
  output logic               axis_out_tvalid,
  input  logic               axis_out_tready,

  // Job acceptance
  output logic                           acc_valid,
  input  logic                           acc_ready,
  output logic              [SLOT_W-1:0] acc_slot,
  output spb_op_e                        acc_op,
  input  logic              [COPY_W-1:0] acc_copy,
  input  logic              [ GEN_W-1:0] acc_gen,
  input  spb_prof_hdr_t                  acc_hdr,
  input  spb_prof_derived_t              acc_derived,
  input  logic                           acc_ok,
  input  spb_cause_e                     acc_cause,

  // Slot commits
  input logic              commit_evt,
  input logic [SLOT_W-1:0] commit_evt_slot,
  input logic [ GEN_W-1:0] commit_evt_gen,

  // Jobs to the decoder core
  output logic              core_job_valid,
  input  logic              core_job_ready,
  output spb_job_t          core_job,
  output spb_prof_hdr_t     core_job_hdr,
  output spb_prof_derived_t core_job_derived,

  // Combined LLRs to the decoder core
  output logic                                      core_llr_valid,
  input  logic                                      core_llr_ready,
  output logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  output logic                                      core_llr_last,
  output logic                                      core_llr_abort,
  output spb_cause_e                                core_llr_cause,

  // Results from the decoder core
  input  logic                        core_res_valid,
  output logic                        core_res_ready,
  input  spb_job_t                    core_res_job,
  input  spb_status_e                 core_res_status,
  input  logic        [   ITER_W-1:0] core_res_iters,
  input  spb_cause_e                  core_res_cause,
  input  logic        [LLR_CNT_W-1:0] core_res_bits,
  input  logic                        core_out_valid,
  output logic                        core_out_ready,
  input  logic        [  AXIS_DW-1:0] core_out_data,
  input  logic                        core_out_last,

  // Aborts
  input  logic             abort_valid,
  output logic             core_abort_valid,
  output logic [SEQ_W-1:0] core_abort_seq,

  // Events
  output logic [IRQ_W-1:0] irq_evt,
  output logic             accepted_inc,
  output logic             completed_inc
);

  // ---------------------------------------------------------------------------
  // Burst front end
  // ---------------------------------------------------------------------------
  logic                                fe_job_valid;
  logic                                fe_job_ready;
  spb_job_t                            fe_job;
  spb_prof_hdr_t                       fe_job_hdr;
  spb_prof_derived_t                   fe_job_derived;
  logic [LLR_CNT_W-1:0]                fe_job_llrs;
  logic                                fe_job_fail;
  spb_cause_e                          fe_job_cause;
  logic                                fe_job_has_data;
  logic                                fe_abort;
  logic                                fe_busy;
  logic [SEQ_W-1:0]                    fe_next_seq;
  logic                                burst_error;
  logic                                buf_valid;
  logic                                buf_ready;
  logic [AXIS_DW-1:0]                  buf_data;
  logic                                buf_last;

  spb_burst_fe u_burst_fe (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .axis_in_tdata (axis_in_tdata),
    .axis_in_tuser (axis_in_tuser),
    .axis_in_tlast (axis_in_tlast),
    .axis_in_tvalid(axis_in_tvalid),
    .axis_in_tready(axis_in_tready),
    .acc_valid     (acc_valid),
    .acc_ready     (acc_ready),
    .acc_slot      (acc_slot),
    .acc_op        (acc_op),
    .acc_copy      (acc_copy),
    .acc_gen       (acc_gen),
    .acc_hdr       (acc_hdr),
    .acc_derived   (acc_derived),
    .acc_ok        (acc_ok),
    .acc_cause     (acc_cause),
    .job_valid     (fe_job_valid),
    .job_ready     (fe_job_ready),
    .job           (fe_job),
    .job_hdr       (fe_job_hdr),
    .job_derived   (fe_job_derived),
    .job_llrs      (fe_job_llrs),
    .job_fail      (fe_job_fail),
    .job_cause     (fe_job_cause),
    .job_has_data  (fe_job_has_data),
    .buf_valid     (buf_valid),
    .buf_ready     (buf_ready),
    .buf_data      (buf_data),
    .buf_last      (buf_last),
    .abort_held    (fe_abort),
    .busy          (fe_busy),
    .next_seq      (fe_next_seq),
    .accepted      (accepted_inc),
    .burst_error   (burst_error)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  localparam int ERASED_W = 6;

  logic                                sj_valid;
  logic                                sj_ready;
  logic [HARQ_W-1:0]                   sj_proc;
  logic [SLOT_W-1:0]                   sj_slot;
  logic [GEN_W-1:0]                    sj_gen;
  logic                                sj_new_data;
  logic [LLR_CNT_W-1:0]                sj_llrs;
  logic                                sj_erase;
  logic                                sj_abort;
  logic                                sj_end;
  logic                                sj_busy;

  logic                                rr_job_valid;
  logic                                rr_job_ready;
  logic [COL_W-1:0]                    rr_job_n;
  logic [FIELD_M_W-1:0]                rr_job_m;
  logic [COL_W-1:0]                    rr_job_k;
  logic [COL_W-1:0]                    rr_job_punct;
  logic [LLR_CNT_W-1:0]                rr_job_llrs;
  logic                                rr_job_new_data;
  logic                                rr_job_erase;
  logic                                rr_tx_valid;
  logic                                rr_tx_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_tx_data;
  logic                                rr_tx_last;
  logic                                rr_old_valid;
  logic                                rr_old_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_old_data;
  logic                                rr_llr_valid;
  logic                                rr_llr_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data;
  logic                                rr_llr_last;
  logic                                rr_wb_valid;
  logic                                rr_wb_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_wb_data;
  logic                                rr_wb_last;
  logic                                rr_done_valid;
  logic                                rr_done_ready;
  logic                                rr_done_length_error;
  logic                                res_taken;
  logic                                res_erased;
  logic                                seq_abort_valid;

  spb_inline_seq #(
    .ERASED_W(ERASED_W)
  ) u_seq (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fe_job_valid        (fe_job_valid),
    .fe_job_ready        (fe_job_ready),
    .fe_job              (fe_job),
    .fe_job_hdr          (fe_job_hdr),
    .fe_job_derived      (fe_job_derived),
    .fe_job_llrs         (fe_job_llrs),
    .fe_job_fail         (fe_job_fail),
    .fe_job_cause        (fe_job_cause),
    .fe_job_has_data     (fe_job_has_data),
    .fe_busy             (fe_busy),
    .fe_next_seq         (fe_next_seq),
    .fe_abort            (fe_abort),
    .buf_valid           (buf_valid),
    .buf_ready           (buf_ready),
    .buf_data            (buf_data),
    .buf_last            (buf_last),
    .sj_valid            (sj_valid),
    .sj_ready            (sj_ready),
    .sj_proc             (sj_proc),
    .sj_slot             (sj_slot),
    .sj_gen              (sj_gen),
    .sj_new_data         (sj_new_data),
    .sj_llrs             (sj_llrs),
    .sj_erase            (sj_erase),
    .sj_abort            (sj_abort),
    .sj_end              (sj_end),
    .sj_busy             (sj_busy),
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
    .rr_llr_valid        (rr_llr_valid),
    .rr_llr_ready        (rr_llr_ready),
    .rr_llr_data         (rr_llr_data),
    .rr_llr_last         (rr_llr_last),
    .rr_done_valid       (rr_done_valid),
    .rr_done_ready       (rr_done_ready),
    .rr_done_length_error(rr_done_length_error),
    .core_job_valid      (core_job_valid),
    .core_job_ready      (core_job_ready),
    .core_job            (core_job),
    .core_job_hdr        (core_job_hdr),
    .core_job_derived    (core_job_derived),
    .core_llr_valid      (core_llr_valid),
    .core_llr_ready      (core_llr_ready),
    .core_llr_data       (core_llr_data),
    .core_llr_last       (core_llr_last),
    .core_llr_abort      (core_llr_abort),
    .core_llr_cause      (core_llr_cause),
    .core_abort_valid    (core_abort_valid),
    .core_abort_seq      (core_abort_seq),
    .res_taken           (res_taken),
    .res_seq             (core_res_job.seq[ERASED_W-1:0]),
    .res_erased          (res_erased),
    .abort_valid         (seq_abort_valid)
  );

  // ---------------------------------------------------------------------------
  // HARQ buffers and rate recovery
  // ---------------------------------------------------------------------------
  spb_harq_mem u_harq_mem (
    .clk         (clk),
    .rst_n       (rst_n),
    .sj_valid    (sj_valid),
    .sj_ready    (sj_ready),
    .sj_proc     (sj_proc),
    .sj_slot     (sj_slot),
    .sj_gen      (sj_gen),
    .sj_new_data (sj_new_data),
    .sj_llrs     (sj_llrs),
    .sj_erase    (sj_erase),
    .sj_abort    (sj_abort),
    .sj_end      (sj_end),
    .sj_busy     (sj_busy),
    .old_valid   (rr_old_valid),
    .old_ready   (rr_old_ready),
    .old_data    (rr_old_data),
    .wb_valid    (rr_wb_valid),
    .wb_ready    (rr_wb_ready),
    .wb_data     (rr_wb_data),
    .wb_last     (rr_wb_last),
    .commit_valid(commit_evt),
    .commit_slot (commit_evt_slot),
    .commit_gen  (commit_evt_gen)
  );

  spb_rate_rec u_rate_rec (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_valid        (rr_job_valid),
    .job_ready        (rr_job_ready),
    .job_n            (rr_job_n),
    .job_m            (rr_job_m),
    .job_k            (rr_job_k),
    .job_punct        (rr_job_punct),
    .job_llrs         (rr_job_llrs),
    .job_new_data     (rr_job_new_data),
    .job_erase        (rr_job_erase),
    .tx_valid         (rr_tx_valid),
    .tx_ready         (rr_tx_ready),
    .tx_data          (rr_tx_data),
    .tx_last          (rr_tx_last),
    .old_valid        (rr_old_valid),
    .old_ready        (rr_old_ready),
    .old_data         (rr_old_data),
    .llr_valid        (rr_llr_valid),
    .llr_ready        (rr_llr_ready),
    .llr_data         (rr_llr_data),
    .llr_last         (rr_llr_last),
    .wb_valid         (rr_wb_valid),
    .wb_ready         (rr_wb_ready),
    .wb_data          (rr_wb_data),
    .wb_last          (rr_wb_last),
    .done_valid       (rr_done_valid),
    .done_ready       (rr_done_ready),
    .done_length_error(rr_done_length_error)
  );

  // ---------------------------------------------------------------------------
  // Output packets
  // ---------------------------------------------------------------------------
  logic packet_busy;
  logic packet_done;

  spb_out_packet u_out_packet (
    .clk            (clk),
    .rst_n          (rst_n),
    .res_valid      (core_res_valid),
    .res_ready      (core_res_ready),
    .res_job        (core_res_job),
    .res_status     (core_res_status),
    .res_iters      (core_res_iters),
    .res_cause      (core_res_cause),
    .res_harq_erased(res_erased),
    .res_bits       (core_res_bits),
    .out_valid      (core_out_valid),
    .out_ready      (core_out_ready),
    .out_data       (core_out_data),
    .out_last       (core_out_last),
    .axis_out_tdata (axis_out_tdata),
    .axis_out_tlast (axis_out_tlast),
    .axis_out_tvalid(axis_out_tvalid),
    .axis_out_tready(axis_out_tready),
    .packet_busy    (packet_busy),
    .packet_done    (packet_done)
  );

  // An abort while a packet is under way names the job of that packet, whose
  // status is already final, so it is dropped here rather than passed on to
  // the next job.
  assign seq_abort_valid = abort_valid && !packet_busy;

  assign res_taken     = core_res_valid && core_res_ready;
  assign completed_inc = packet_done;

  always_comb begin
    irq_evt                  = '0;
    irq_evt[IRQ_COMPLETION]  = packet_done;
    irq_evt[IRQ_BURST_ERROR] = burst_error;
  end

endmodule
