// =============================================================================
// tb_burst_fe.sv : burst front end testbench top
// =============================================================================

module tb_burst_fe
  import spb_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                enable,

  input  logic [AXIS_DW-1:0]                  axis_in_tdata,
  input  logic [AXIS_USER_W-1:0]              axis_in_tuser,
  input  logic                                axis_in_tlast,
  input  logic                                axis_in_tvalid,
  output logic                                axis_in_tready,

  output logic                                acc_valid,
  input  logic                                acc_ready,
  output logic [SLOT_W-1:0]                   acc_slot,
  output logic                                acc_op,
  input  logic [COPY_W-1:0]                   acc_copy,
  input  logic [GEN_W-1:0]                    acc_gen,
  input  logic [$bits(spb_prof_hdr_t)-1:0]    acc_hdr,
  input  logic [$bits(spb_prof_derived_t)-1:0] acc_derived,
  input  logic                                acc_ok,
  input  logic [CAUSE_W-1:0]                  acc_cause,

  output logic                                job_valid,
  input  logic                                job_ready,
  output logic [$bits(spb_job_t)-1:0]         job,
  output logic [$bits(spb_prof_hdr_t)-1:0]    job_hdr,
  output logic [$bits(spb_prof_derived_t)-1:0] job_derived,
  output logic [LLR_CNT_W-1:0]                job_llrs,
  output logic                                job_fail,
  output logic [CAUSE_W-1:0]                  job_cause,
  output logic                                job_has_data,

  output logic                                buf_valid,
  input  logic                                buf_ready,
  output logic [AXIS_DW-1:0]                  buf_data,
  input  logic                                buf_last,

  input  logic                                abort_held,
  output logic                                busy,
  output logic [SEQ_W-1:0]                    next_seq,
  output logic                                accepted,
  output logic                                burst_error,

  // Decoded header fields, to check the testbench packing
  output logic [FIELD_M_W-1:0]                probe_m,
  output logic [COL_W-1:0]                    probe_n,
  output logic [COL_W-1:0]                    probe_punct3,
  output logic [COL_W-1:0]                    probe_k
);

  spb_op_e           acc_op_e;
  spb_job_t          job_s;
  spb_prof_hdr_t     job_hdr_s;
  spb_prof_derived_t job_derived_s;
  spb_cause_e        job_cause_e;

  spb_burst_fe u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .axis_in_tdata  (axis_in_tdata),
    .axis_in_tuser  (axis_in_tuser),
    .axis_in_tlast  (axis_in_tlast),
    .axis_in_tvalid (axis_in_tvalid),
    .axis_in_tready (axis_in_tready),
    .acc_valid      (acc_valid),
    .acc_ready      (acc_ready),
    .acc_slot       (acc_slot),
    .acc_op         (acc_op_e),
    .acc_copy       (acc_copy),
    .acc_gen        (acc_gen),
    .acc_hdr        (spb_prof_hdr_t'(acc_hdr)),
    .acc_derived    (spb_prof_derived_t'(acc_derived)),
    .acc_ok         (acc_ok),
    .acc_cause      (spb_cause_e'(acc_cause)),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job            (job_s),
    .job_hdr        (job_hdr_s),
    .job_derived    (job_derived_s),
    .job_llrs       (job_llrs),
    .job_fail       (job_fail),
    .job_cause      (job_cause_e),
    .job_has_data   (job_has_data),
    .buf_valid      (buf_valid),
    .buf_ready      (buf_ready),
    .buf_data       (buf_data),
    .buf_last       (buf_last),
    .abort_held     (abort_held),
    .busy           (busy),
    .next_seq       (next_seq),
    .accepted       (accepted),
    .burst_error    (burst_error)
  );

  assign acc_op      = acc_op_e;
  assign job         = job_s;
  assign job_hdr     = job_hdr_s;
  assign job_derived = job_derived_s;
  assign job_cause   = job_cause_e;

  spb_prof_hdr_t     probe_hdr;
  spb_prof_derived_t probe_derived;

  assign probe_hdr     = spb_prof_hdr_t'(acc_hdr);
  assign probe_derived = spb_prof_derived_t'(acc_derived);
  assign probe_m       = probe_hdr.m;
  assign probe_n       = probe_hdr.n;
  assign probe_punct3  = probe_hdr.punct[3];
  assign probe_k       = probe_derived.k;

endmodule
