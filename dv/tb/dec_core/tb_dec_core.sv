// =============================================================================
// tb_dec_core.sv : decoder core testbench top
// =============================================================================

module tb_dec_core
  import spb_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,

  input  logic                                          job_valid,
  output logic                                          job_ready,
  input  spb_job_t                                      job,
  input  spb_prof_hdr_t                                 job_hdr,
  input  spb_prof_derived_t                             job_der,

  input  logic                                          llr_valid,
  output logic                                          llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0]           llr_data,
  input  logic                                          llr_last,
  input  logic                                          llr_abort,
  input  spb_cause_e                                    llr_cause,

  output logic           [NUM_DEC_SLOTS-1:0]            et_req_valid,
  input  logic           [NUM_DEC_SLOTS-1:0]            et_req_ready,
  output logic           [NUM_DEC_SLOTS-1:0][COPY_W-1:0] et_req_copy,
  output logic           [NUM_DEC_SLOTS-1:0][ETAB_AW-1:0] et_req_addr,
  input  logic           [NUM_DEC_SLOTS-1:0]            et_rsp_valid,
  input  spb_etab_word_t [NUM_DEC_SLOTS-1:0]            et_rsp_data,

  output logic                                          rel_valid,
  output logic [COPY_W-1:0]                             rel_copy,

  input  logic                                          abort_valid,
  input  logic [SEQ_W-1:0]                              abort_seq,

  output logic                                          res_valid,
  input  logic                                          res_ready,
  output spb_job_t                                      res_job,
  output spb_status_e                                   res_status,
  output logic [ITER_W-1:0]                             res_iters,
  output spb_cause_e                                    res_cause,
  output logic [LLR_CNT_W-1:0]                          res_info_bits,

  output logic                                          bits_valid,
  input  logic                                          bits_ready,
  output logic [AXIS_DW-1:0]                            bits_data,
  output logic                                          bits_last
);

  spb_dec_core u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job           (job),
    .job_hdr       (job_hdr),
    .job_der       (job_der),
    .llr_valid     (llr_valid),
    .llr_ready     (llr_ready),
    .llr_data      (llr_data),
    .llr_last      (llr_last),
    .llr_abort     (llr_abort),
    .llr_cause     (llr_cause),
    .et_req_valid  (et_req_valid),
    .et_req_ready  (et_req_ready),
    .et_req_copy   (et_req_copy),
    .et_req_addr   (et_req_addr),
    .et_rsp_valid  (et_rsp_valid),
    .et_rsp_data   (et_rsp_data),
    .rel_valid     (rel_valid),
    .rel_copy      (rel_copy),
    .abort_valid   (abort_valid),
    .abort_seq     (abort_seq),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_job       (res_job),
    .res_status    (res_status),
    .res_iters     (res_iters),
    .res_cause     (res_cause),
    .res_info_bits (res_info_bits),
    .bits_valid    (bits_valid),
    .bits_ready    (bits_ready),
    .bits_data     (bits_data),
    .bits_last     (bits_last)
  );

endmodule
