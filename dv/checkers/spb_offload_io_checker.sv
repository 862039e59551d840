// =============================================================================
// spb_offload_io_checker.sv : assertions of the Offload I/O block
// =============================================================================

module spb_offload_io_checker
  import spb_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      core_job_valid,
  input logic                                      core_job_ready,
  input spb_job_t                                  core_job,
  input logic                                      core_llr_valid,
  input logic                                      core_llr_ready,
  input logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  input logic                                      core_llr_last,
  input logic                                      core_llr_abort,
  input spb_cause_e                                core_llr_cause,
  input logic                                      accepted_inc,
  input logic                                      completed_inc,
  input logic                                      res_taken,
  input logic       [        SEQ_W-1:0]            res_seq,
  input logic                                      job_push,
  input logic       [        SEQ_W-1:0]            job_seq,
  input logic                                      abort_hit,
  input logic       [        SEQ_W-1:0]            abort_seq,
  input logic                                      cpl_valid,
  input spb_cpl_t                                  cpl
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Checked from the second edge in reset, once the reset has been applied
  logic reset_held_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_held_q <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !core_job_valid && !core_llr_valid);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) core_job_valid && !core_job_ready |=> core_job_valid && $stable(
      core_job
  ));

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) core_llr_valid && !core_llr_ready |=> core_llr_valid && $stable(
      core_llr_data
  ) && $stable(
      core_llr_last
  ) && $stable(
      core_llr_abort
  ) && $stable(
      core_llr_cause
  ));

  a_abort_last :
  assert property (@(posedge clk) disable iff (!rst_n) core_llr_valid && core_llr_abort |-> core_llr_last);

  // ---------------------------------------------------------------------------
  // One record per accepted job
  // ---------------------------------------------------------------------------
  logic [SEQ_W:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (SEQ_W + 1)'(accepted_inc) - (SEQ_W + 1)'(completed_inc);
    end
  end

  a_record_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) completed_inc |-> in_flight_q != '0 || accepted_inc);

  // ---------------------------------------------------------------------------
  // Aborts before the completion leaves
  // ---------------------------------------------------------------------------
  // An abort that names a job whose completion has not left for its ring must
  // end a converged or failed job as ABORTED. Jobs in flight are at most four
  // rings of 16, so the low six sequence bits name one job.
  localparam int NAMED_W = 6;

  logic [(1 << NAMED_W)-1:0] named_q;
  logic [(1 << NAMED_W)-1:0] taken_q;
  logic [(1 << NAMED_W)-1:0] late_q;
  logic                      cpl_named;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_q <= '0;
      taken_q <= '0;
      late_q  <= '0;
    end else begin
      if (job_push) begin
        named_q[job_seq[NAMED_W-1:0]] <= 1'b0;
        taken_q[job_seq[NAMED_W-1:0]] <= 1'b0;
        late_q[job_seq[NAMED_W-1:0]]  <= 1'b0;
      end
      if (res_taken) begin
        taken_q[res_seq[NAMED_W-1:0]] <= 1'b1;
      end
      if (abort_hit) begin
        named_q[abort_seq[NAMED_W-1:0]] <= 1'b1;
        late_q[abort_seq[NAMED_W-1:0]]  <= taken_q[abort_seq[NAMED_W-1:0]]
                                        || (res_taken && res_seq == abort_seq);
      end
    end
  end

  assign cpl_named = named_q[cpl.seq[NAMED_W-1:0]];

  a_abort_before_completion :
  assert property (@(posedge clk) disable iff (!rst_n) abort_hit |-> !(cpl_valid && cpl.seq == abort_seq));

  a_abort_applied :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl_named |->
      cpl.status == ST_ABORTED || cpl.status == ST_BAD_PROFILE);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_job_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_job_valid && !core_job_ready);

  c_llr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_llr_valid && !core_llr_ready);

  c_abort_after_result :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && late_q[cpl.seq[NAMED_W-1:0]]
      && cpl.cause == CAUSE_SW_ABORT);

  c_llr_abort :
  cover property (@(posedge clk) disable iff (!rst_n) core_llr_valid && core_llr_ready && core_llr_abort);

endmodule
