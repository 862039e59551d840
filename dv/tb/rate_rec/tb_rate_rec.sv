// =============================================================================
// tb_rate_rec.sv : rate recovery testbench top
// =============================================================================

module tb_rate_rec
  import spb_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  input  logic                 job_valid,
  output logic                 job_ready,
  input  logic [COL_W-1:0]     job_n,
  input  logic [FIELD_M_W-1:0] job_m,
  input  logic [COL_W-1:0]     job_k,
  input  logic [COL_W-1:0]     job_punct,
  input  logic [LLR_CNT_W-1:0] job_llrs,
  input  logic                 job_new_data,
  input  logic                 job_erase,

  input  logic                 tx_valid,
  output logic                 tx_ready,
  input  logic [AXIS_DW-1:0]   tx_data,
  input  logic                 tx_last,

  input  logic                 old_valid,
  output logic                 old_ready,
  input  logic [AXIS_DW-1:0]   old_data,

  output logic                 llr_valid,
  input  logic                 llr_ready,
  output logic [AXIS_DW-1:0]   llr_data,
  output logic                 llr_last,

  output logic                 wb_valid,
  input  logic                 wb_ready,
  output logic [AXIS_DW-1:0]   wb_data,
  output logic                 wb_last,

  output logic                 done_valid,
  input  logic                 done_ready,
  output logic                 done_length_error
);

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat_t;

  beat_t llr_beat;
  beat_t wb_beat;

  spb_rate_rec u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job_n             (job_n),
    .job_m             (job_m),
    .job_k             (job_k),
    .job_punct         (job_punct),
    .job_llrs          (job_llrs),
    .job_new_data      (job_new_data),
    .job_erase         (job_erase),
    .tx_valid          (tx_valid),
    .tx_ready          (tx_ready),
    .tx_data           (beat_t'(tx_data)),
    .tx_last           (tx_last),
    .old_valid         (old_valid),
    .old_ready         (old_ready),
    .old_data          (beat_t'(old_data)),
    .llr_valid         (llr_valid),
    .llr_ready         (llr_ready),
    .llr_data          (llr_beat),
    .llr_last          (llr_last),
    .wb_valid          (wb_valid),
    .wb_ready          (wb_ready),
    .wb_data           (wb_beat),
    .wb_last           (wb_last),
    .done_valid        (done_valid),
    .done_ready        (done_ready),
    .done_length_error (done_length_error)
  );

  assign llr_data = llr_beat;
  assign wb_data  = wb_beat;

endmodule
