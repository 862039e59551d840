// =============================================================================
// tb_job_router.sv : job router testbench top with engine stand-ins
// =============================================================================

module tb_job_router
  import spb_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // I/O block side, driven by the C++ testbench
  input  logic                                 core_job_valid,
  output logic                                 core_job_ready,
  input  logic [$bits(spb_job_t)-1:0]          core_job,
  input  logic [$bits(spb_prof_hdr_t)-1:0]     core_job_hdr,
  input  logic [$bits(spb_prof_derived_t)-1:0] core_job_derived,
  input  logic                                 core_llr_valid,
  output logic                                 core_llr_ready,
  input  logic [AXIS_DW-1:0]                   core_llr_data,
  input  logic                                 core_llr_last,
  input  logic                                 core_llr_abort,
  input  logic [CAUSE_W-1:0]                   core_llr_cause,
  output logic                                 core_res_valid,
  input  logic                                 core_res_ready,
  output logic [$bits(spb_job_t)-1:0]          core_res_job,
  output logic [1:0]                           core_res_status,
  output logic [ITER_W-1:0]                    core_res_iters,
  output logic [CAUSE_W-1:0]                   core_res_cause,
  output logic [LLR_CNT_W-1:0]                 core_res_bits,
  output logic                                 core_out_valid,
  input  logic                                 core_out_ready,
  output logic [AXIS_DW-1:0]                   core_out_data,
  output logic                                 core_out_last,
  input  logic                                 core_abort_valid,
  input  logic [SEQ_W-1:0]                     core_abort_seq,

  // Observation
  output logic                                 dec_abort_valid,
  output logic [SEQ_W-1:0]                     dec_abort_seq,
  output logic [7:0]                           dec_error,
  output logic [7:0]                           enc_error
);

  spb_job_t                            dec_job;
  spb_prof_hdr_t                       dec_job_hdr;
  spb_prof_derived_t                   dec_job_der;
  logic                                dec_job_valid;
  logic                                dec_job_ready;
  logic                                dec_llr_valid;
  logic                                dec_llr_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] dec_llr_data;
  logic                                dec_llr_last;
  logic                                dec_llr_abort;
  spb_cause_e                          dec_llr_cause;
  logic                                dec_res_valid;
  logic                                dec_res_ready;
  spb_job_t                            dec_res_job;
  spb_status_e                         dec_res_status;
  logic [ITER_W-1:0]                   dec_res_iters;
  spb_cause_e                          dec_res_cause;
  logic [LLR_CNT_W-1:0]                dec_res_info_bits;
  logic                                dec_bits_valid;
  logic                                dec_bits_ready;
  logic [AXIS_DW-1:0]                  dec_bits_data;
  logic                                dec_bits_last;

  logic                                enc_job_valid;
  logic                                enc_job_ready;
  spb_job_t                            enc_job;
  spb_prof_hdr_t                       enc_job_hdr;
  spb_prof_derived_t                   enc_job_derived;
  logic                                enc_info_valid;
  logic                                enc_info_ready;
  logic [AXI_DW-1:0]                   enc_info_data;
  logic                                enc_info_last;
  logic                                enc_cw_valid;
  logic                                enc_cw_ready;
  logic [AXI_DW-1:0]                   enc_cw_data;
  logic                                enc_cw_last;
  logic                                enc_done_valid;
  logic                                enc_done_ready;
  spb_cpl_t                            enc_done_cpl;

  spb_job_t                            res_job_s;
  spb_status_e                         res_status_s;
  spb_cause_e                          res_cause_s;

  spb_job_router u_router (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_job_valid    (core_job_valid),
    .core_job_ready    (core_job_ready),
    .core_job          (spb_job_t'(core_job)),
    .core_job_hdr      (spb_prof_hdr_t'(core_job_hdr)),
    .core_job_derived  (spb_prof_derived_t'(core_job_derived)),
    .core_llr_valid    (core_llr_valid),
    .core_llr_ready    (core_llr_ready),
    .core_llr_data     (core_llr_data),
    .core_llr_last     (core_llr_last),
    .core_llr_abort    (core_llr_abort),
    .core_llr_cause    (spb_cause_e'(core_llr_cause)),
    .core_res_valid    (core_res_valid),
    .core_res_ready    (core_res_ready),
    .core_res_job      (res_job_s),
    .core_res_status   (res_status_s),
    .core_res_iters    (core_res_iters),
    .core_res_cause    (res_cause_s),
    .core_res_bits     (core_res_bits),
    .core_out_valid    (core_out_valid),
    .core_out_ready    (core_out_ready),
    .core_out_data     (core_out_data),
    .core_out_last     (core_out_last),
    .core_abort_valid  (core_abort_valid),
    .core_abort_seq    (core_abort_seq),
    .dec_job_valid     (dec_job_valid),
    .dec_job_ready     (dec_job_ready),
    .dec_job           (dec_job),
    .dec_job_hdr       (dec_job_hdr),
    .dec_job_der       (dec_job_der),
    .dec_llr_valid     (dec_llr_valid),
    .dec_llr_ready     (dec_llr_ready),
    .dec_llr_data      (dec_llr_data),
    .dec_llr_last      (dec_llr_last),
    .dec_llr_abort     (dec_llr_abort),
    .dec_llr_cause     (dec_llr_cause),
    .dec_abort_valid   (dec_abort_valid),
    .dec_abort_seq     (dec_abort_seq),
    .dec_res_valid     (dec_res_valid),
    .dec_res_ready     (dec_res_ready),
    .dec_res_job       (dec_res_job),
    .dec_res_status    (dec_res_status),
    .dec_res_iters     (dec_res_iters),
    .dec_res_cause     (dec_res_cause),
    .dec_res_info_bits (dec_res_info_bits),
    .dec_bits_valid    (dec_bits_valid),
    .dec_bits_ready    (dec_bits_ready),
    .dec_bits_data     (dec_bits_data),
    .dec_bits_last     (dec_bits_last),
    .enc_job_valid     (enc_job_valid),
    .enc_job_ready     (enc_job_ready),
    .enc_job           (enc_job),
    .enc_job_hdr       (enc_job_hdr),
    .enc_job_derived   (enc_job_derived),
    .enc_info_valid    (enc_info_valid),
    .enc_info_ready    (enc_info_ready),
    .enc_info_data     (enc_info_data),
    .enc_info_last     (enc_info_last),
    .enc_cw_valid      (enc_cw_valid),
    .enc_cw_ready      (enc_cw_ready),
    .enc_cw_data       (enc_cw_data),
    .enc_cw_last       (enc_cw_last),
    .enc_done_valid    (enc_done_valid),
    .enc_done_ready    (enc_done_ready),
    .enc_done_cpl      (enc_done_cpl)
  );

  assign core_res_job    = res_job_s;
  assign core_res_status = res_status_s;
  assign core_res_cause  = res_cause_s;

  tb_dec_standin u_dec (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (dec_job_valid),
    .job_ready     (dec_job_ready),
    .job           (dec_job),
    .llr_valid     (dec_llr_valid),
    .llr_ready     (dec_llr_ready),
    .llr_data      (dec_llr_data),
    .llr_last      (dec_llr_last),
    .llr_abort     (dec_llr_abort),
    .llr_cause     (dec_llr_cause),
    .abort_valid   (dec_abort_valid),
    .abort_seq     (dec_abort_seq),
    .res_valid     (dec_res_valid),
    .res_ready     (dec_res_ready),
    .res_job       (dec_res_job),
    .res_status    (dec_res_status),
    .res_iters     (dec_res_iters),
    .res_cause     (dec_res_cause),
    .res_info_bits (dec_res_info_bits),
    .bits_valid    (dec_bits_valid),
    .bits_ready    (dec_bits_ready),
    .bits_data     (dec_bits_data),
    .bits_last     (dec_bits_last),
    .error_code    (dec_error)
  );

  tb_enc_standin u_enc (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (enc_job_valid),
    .job_ready   (enc_job_ready),
    .job         (enc_job),
    .job_hdr     (enc_job_hdr),
    .job_derived (enc_job_derived),
    .info_valid  (enc_info_valid),
    .info_ready  (enc_info_ready),
    .info_data   (enc_info_data),
    .info_last   (enc_info_last),
    .cw_valid    (enc_cw_valid),
    .cw_ready    (enc_cw_ready),
    .cw_data     (enc_cw_data),
    .cw_last     (enc_cw_last),
    .done_valid  (enc_done_valid),
    .done_ready  (enc_done_ready),
    .done_cpl    (enc_done_cpl),
    .error_code  (enc_error)
  );

endmodule
