// =============================================================================
// tb_harq_mem.sv : Inline I/O testbench top for the HARQ tests
// =============================================================================

module tb_harq_mem
  import spb_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 enable,

  input  logic [AXIS_DW-1:0]                   axis_in_tdata,
  input  logic [AXIS_USER_W-1:0]               axis_in_tuser,
  input  logic                                 axis_in_tlast,
  input  logic                                 axis_in_tvalid,
  output logic                                 axis_in_tready,

  output logic [AXIS_DW-1:0]                   axis_out_tdata,
  output logic                                 axis_out_tlast,
  output logic                                 axis_out_tvalid,
  input  logic                                 axis_out_tready,

  output logic                                 acc_valid,
  input  logic                                 acc_ready,
  output logic [SLOT_W-1:0]                    acc_slot,
  input  logic [COPY_W-1:0]                    acc_copy,
  input  logic [GEN_W-1:0]                     acc_gen,
  input  logic [$bits(spb_prof_hdr_t)-1:0]     acc_hdr,
  input  logic [$bits(spb_prof_derived_t)-1:0] acc_derived,
  input  logic                                 acc_ok,
  input  logic [CAUSE_W-1:0]                   acc_cause,
  input  logic                                 commit_evt,
  input  logic [SLOT_W-1:0]                    commit_evt_slot,
  input  logic [GEN_W-1:0]                     commit_evt_gen,

  output logic                                 core_job_valid,
  input  logic                                 core_job_ready,
  output logic [$bits(spb_job_t)-1:0]          core_job,
  output logic [$bits(spb_prof_hdr_t)-1:0]     core_job_hdr,
  output logic [$bits(spb_prof_derived_t)-1:0] core_job_derived,

  output logic                                 core_llr_valid,
  input  logic                                 core_llr_ready,
  output logic [AXIS_DW-1:0]                   core_llr_data,
  output logic                                 core_llr_last,
  output logic                                 core_llr_abort,
  output logic [CAUSE_W-1:0]                   core_llr_cause,

  input  logic                                 core_res_valid,
  output logic                                 core_res_ready,
  input  logic [$bits(spb_job_t)-1:0]          core_res_job,
  input  logic [1:0]                           core_res_status,
  input  logic [ITER_W-1:0]                    core_res_iters,
  input  logic [CAUSE_W-1:0]                   core_res_cause,
  input  logic [LLR_CNT_W-1:0]                 core_res_bits,
  input  logic                                 core_out_valid,
  output logic                                 core_out_ready,
  input  logic [AXIS_DW-1:0]                   core_out_data,
  input  logic                                 core_out_last,

  input  logic                                 abort_valid,
  output logic                                 core_abort_valid,
  output logic [SEQ_W-1:0]                     core_abort_seq,

  output logic [IRQ_W-1:0]                     irq_evt,
  output logic                                 accepted_inc,
  output logic                                 completed_inc
);

  spb_op_e                             acc_op;
  spb_job_t                            core_job_s;
  spb_prof_hdr_t                       core_job_hdr_s;
  spb_prof_derived_t                   core_job_derived_s;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_beat;
  spb_cause_e                          core_llr_cause_e;

  spb_inline_io u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .enable               (enable),
    .axis_in_tdata        (axis_in_tdata),
    .axis_in_tuser        (axis_in_tuser),
    .axis_in_tlast        (axis_in_tlast),
    .axis_in_tvalid       (axis_in_tvalid),
    .axis_in_tready       (axis_in_tready),
    .axis_out_tdata       (axis_out_tdata),
    .axis_out_tlast       (axis_out_tlast),
    .axis_out_tvalid      (axis_out_tvalid),
    .axis_out_tready      (axis_out_tready),
    .acc_valid            (acc_valid),
    .acc_ready            (acc_ready),
    .acc_slot             (acc_slot),
    .acc_op               (acc_op),
    .acc_copy             (acc_copy),
    .acc_gen              (acc_gen),
    .acc_hdr              (spb_prof_hdr_t'(acc_hdr)),
    .acc_derived          (spb_prof_derived_t'(acc_derived)),
    .acc_ok               (acc_ok),
    .acc_cause            (spb_cause_e'(acc_cause)),
    .commit_evt          (commit_evt),
    .commit_evt_slot     (commit_evt_slot),
    .commit_evt_gen      (commit_evt_gen),
    .core_job_valid       (core_job_valid),
    .core_job_ready       (core_job_ready),
    .core_job             (core_job_s),
    .core_job_hdr         (core_job_hdr_s),
    .core_job_derived     (core_job_derived_s),
    .core_llr_valid       (core_llr_valid),
    .core_llr_ready       (core_llr_ready),
    .core_llr_data        (core_llr_beat),
    .core_llr_last        (core_llr_last),
    .core_llr_abort       (core_llr_abort),
    .core_llr_cause       (core_llr_cause_e),
    .core_res_valid       (core_res_valid),
    .core_res_ready       (core_res_ready),
    .core_res_job         (spb_job_t'(core_res_job)),
    .core_res_status      (spb_status_e'(core_res_status)),
    .core_res_iters       (core_res_iters),
    .core_res_cause       (spb_cause_e'(core_res_cause)),
    .core_res_bits        (core_res_bits),
    .core_out_valid       (core_out_valid),
    .core_out_ready       (core_out_ready),
    .core_out_data        (core_out_data),
    .core_out_last        (core_out_last),
    .abort_valid          (abort_valid),
    .core_abort_valid     (core_abort_valid),
    .core_abort_seq       (core_abort_seq),
    .irq_evt              (irq_evt),
    .accepted_inc         (accepted_inc),
    .completed_inc        (completed_inc)
  );

  assign core_job         = core_job_s;
  assign core_job_hdr     = core_job_hdr_s;
  assign core_job_derived = core_job_derived_s;
  assign core_llr_data    = core_llr_beat;
  assign core_llr_cause   = core_llr_cause_e;

endmodule
