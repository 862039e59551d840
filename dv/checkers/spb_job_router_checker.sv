// =============================================================================
// spb_job_router_checker.sv : assertions of the job router
// =============================================================================

module spb_job_router_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Ports
  input logic                        core_job_valid,
  input logic                        core_job_ready,
  input spb_job_t                    core_job,
  input logic                        core_llr_valid,
  input logic                        core_llr_ready,
  input logic                        core_llr_last,
  input logic                        core_llr_abort,
  input logic                        core_res_valid,
  input logic                        core_res_ready,
  input spb_job_t                    core_res_job,
  input spb_status_e                 core_res_status,
  input logic        [   ITER_W-1:0] core_res_iters,
  input spb_cause_e                  core_res_cause,
  input logic        [LLR_CNT_W-1:0] core_res_bits,
  input logic                        core_out_valid,
  input logic                        core_out_ready,
  input logic        [  AXIS_DW-1:0] core_out_data,
  input logic                        core_out_last,
  input logic                        core_abort_valid,
  input logic                        dec_abort_valid,
  input logic        [    SEQ_W-1:0] dec_abort_seq,
  input logic                        dec_job_valid,
  input logic                        dec_job_ready,
  input spb_job_t                    dec_job,
  input logic                        dec_res_valid,
  input logic                        dec_res_ready,
  input spb_job_t                    dec_res_job,
  input logic                        enc_info_valid,
  input logic                        enc_info_ready,
  input logic        [   AXI_DW-1:0] enc_info_data,
  input logic                        enc_info_last,
  input logic                        enc_done_valid,
  input spb_cpl_t                    enc_done_cpl,

  // Internal state
  input logic             stream_valid,
  input logic             to_enc,
  input logic             enc_busy,
  input logic             enc_open,
  input logic             enc_aborted,
  input logic             enc_refused,
  input logic [SEQ_W-1:0] enc_seq,
  input logic             enc_abort_hit
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n) core_res_valid && !core_res_ready |=> core_res_valid && $stable(
      core_res_job
  ) && $stable(
      core_res_status
  ) && $stable(
      core_res_iters
  ) && $stable(
      core_res_cause
  ) && $stable(
      core_res_bits
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) core_out_valid && !core_out_ready |=> core_out_valid && $stable(
      core_out_data
  ) && $stable(
      core_out_last
  ));

  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_info_valid && !enc_info_ready |=> enc_info_valid && $stable(
      enc_info_data
  ) && $stable(
      enc_info_last
  ));

  // The decoder job drops its valid only in a cycle with an abort to pass on
  a_dec_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dec_job_valid && !dec_job_ready |=> $stable(
      dec_job
  ) && (dec_job_valid || core_abort_valid));

  // A repeated abort comes only beside its own job
  a_dec_abort_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_abort_valid && !core_abort_valid |-> dec_job_valid && dec_abort_seq == dec_job.seq);

  c_dec_abort_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) dec_abort_valid && !core_abort_valid && dec_job_ready);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // Every beat belongs to a job already routed, and an encode stream finds
  // its job open on the encoder side.
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n) core_llr_valid |-> stream_valid);

  a_enc_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n) core_llr_valid && to_enc |-> enc_busy && enc_open);

  a_abort_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_llr_valid && core_llr_ready && core_llr_abort |-> core_llr_last);

  // ---------------------------------------------------------------------------
  // Encoder side
  // ---------------------------------------------------------------------------
  a_done_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid |-> enc_busy && enc_done_cpl.seq == enc_seq);

  a_aborted_encodable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_aborted |-> !enc_refused);

  a_aborted_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_done_valid && enc_aborted |-> enc_done_cpl.status == ST_CONVERGED);

  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) enc_abort_hit |-> core_abort_valid && !dec_abort_valid);

  // ---------------------------------------------------------------------------
  // One result per job, in acceptance order
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] job_seq_q;
  logic [SEQ_W-1:0] res_seq_q;
  logic             jobs_seen_q;
  logic             res_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seq_q   <= '0;
      res_seq_q   <= '0;
      jobs_seen_q <= 1'b0;
      res_seen_q  <= 1'b0;
    end else begin
      if (core_job_valid && core_job_ready) begin
        job_seq_q   <= core_job.seq + SEQ_W'(1'b1);
        jobs_seen_q <= 1'b1;
      end
      if (core_res_valid && core_res_ready) begin
        res_seq_q  <= core_res_job.seq + SEQ_W'(1'b1);
        res_seen_q <= 1'b1;
      end
    end
  end

  a_jobs_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_job_valid && core_job_ready && jobs_seen_q |-> core_job.seq == job_seq_q);

  a_results_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && res_seen_q |-> core_res_job.seq == res_seq_q);

  a_decoder_results :
  assert property (@(posedge clk) disable iff (!rst_n) dec_res_valid && dec_res_ready |-> dec_res_job.op == OP_DECODE);

  a_encode_iters :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_job.op == OP_ENCODE |-> core_res_iters == '0);

  a_data_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && !(core_res_status inside {ST_CONVERGED, ST_FAILED}) |-> core_res_bits == '0);

  c_encode_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && core_res_job.op == OP_ENCODE && core_res_status == ST_ABORTED);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_res_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && core_res_status == ST_CONVERGED);

  c_res_failed :
  cover property (@(posedge clk) disable iff (!rst_n) core_res_valid && core_res_ready && core_res_status == ST_FAILED);

  c_res_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && core_res_status == ST_ABORTED);

  c_res_bad_profile :
  cover property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && core_res_status == ST_BAD_PROFILE);

  c_encode_done :
  cover property (@(posedge clk) disable iff (!rst_n)
    core_res_valid && core_res_ready && core_res_job.op == OP_ENCODE && core_res_status == ST_CONVERGED);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) core_abort_valid);

  c_job_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_job_valid && !core_job_ready);

  c_llr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_llr_valid && !core_llr_ready);

  c_res_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_res_valid && !core_res_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_out_valid && !core_out_ready);

  c_info_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) enc_info_valid && !enc_info_ready);

endmodule
