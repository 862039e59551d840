// =============================================================================
// spb_inline_io_checker.sv : assertions of the Inline I/O block
// =============================================================================

module spb_inline_io_checker
  import spb_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      axis_in_tready,
  input logic       [      AXIS_DW-1:0]            axis_out_tdata,
  input logic                                      axis_out_tlast,
  input logic                                      axis_out_tvalid,
  input logic                                      axis_out_tready,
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
  input logic                                      completed_inc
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
  assert property (@(posedge clk)
    !rst_n && reset_held_q |-> !axis_in_tready && !axis_out_tvalid && !core_job_valid && !core_llr_valid);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_out_tvalid && !axis_out_tready |=> axis_out_tvalid && $stable(
      axis_out_tdata
  ) && $stable(
      axis_out_tlast
  ));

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
  // One packet per accepted job
  // ---------------------------------------------------------------------------
  logic [SEQ_W:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (SEQ_W + 1)'(accepted_inc) - (SEQ_W + 1)'(completed_inc);
    end
  end

  a_packet_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) completed_inc |-> in_flight_q != '0 || accepted_inc);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Output header beat
  logic         out_first_q;
  logic         out_header_beat;
  spb_out_hdr_t out_header;

  assign out_header_beat = axis_out_tvalid && axis_out_tready && out_first_q;
  assign out_header      = spb_out_hdr_t'(axis_out_tdata[$bits(spb_out_hdr_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_first_q <= 1'b1;
    end else if (axis_out_tvalid && axis_out_tready) begin
      out_first_q <= axis_out_tlast;
    end
  end

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axis_out_tvalid && !axis_out_tready);

  c_job_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_job_valid && !core_job_ready);

  c_llr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) core_llr_valid && !core_llr_ready);

  c_llr_abort :
  cover property (@(posedge clk) disable iff (!rst_n) core_llr_valid && core_llr_ready && core_llr_abort);

  c_out_converged :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.status == ST_CONVERGED);

  c_out_failed :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.status == ST_FAILED);

  c_out_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.status == ST_ABORTED);

  c_out_bad_profile :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.status == ST_BAD_PROFILE);

  c_cause_profile_bad :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.cause == CAUSE_PROFILE_BAD);

  c_cause_not_committed :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.cause == CAUSE_NOT_COMMITTED);

  c_cause_length :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.cause == CAUSE_LENGTH);

  c_cause_sw_abort :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.cause == CAUSE_SW_ABORT);

  c_harq_erased :
  cover property (@(posedge clk) disable iff (!rst_n) out_header_beat && out_header.harq_erased);

endmodule
