// =============================================================================
// spb_inline.sv : Inline build top, decoder with stream ports
// =============================================================================

module spb_inline
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // APB4 subordinate
  input  logic              apb_psel,
  input  logic              apb_penable,
  input  logic              apb_pwrite,
  input  logic [APB_AW-1:0] apb_paddr,
  input  logic [      31:0] apb_pwdata,
  input  logic [       3:0] apb_pstrb,
  input  logic [       2:0] apb_pprot,
  output logic              apb_pready,
  output logic [      31:0] apb_prdata,
  output logic              apb_pslverr,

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

  output logic irq
);

  localparam bit HAS_RINGS = 1'b0;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  spb_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers and profiles
  // ---------------------------------------------------------------------------
  logic                                   ctrl_enable;
  logic [IRQ_W-1:0]                       irq_evt;
  logic                                   regs_abort_valid;
  logic                                   accepted_inc;
  logic                                   completed_inc;
  logic                                   error_info_valid;
  logic [4:0]                             error_info;
  // An Inline abort names no ring or tag, and the ring register bus has no
  // target in this build.
  logic [RING_W-1:0]                      regs_abort_ring;
  logic [TAG_W-1:0]                       regs_abort_tag;
  spb_rbus_req_t                          ring_rbus_req;
  spb_rbus_rsp_t                          ring_rbus_rsp;

  logic                                   acc_valid;
  logic                                   acc_ready;
  logic [SLOT_W-1:0]                      acc_slot;
  spb_op_e                                acc_op;
  logic [COPY_W-1:0]                      acc_copy;
  logic [GEN_W-1:0]                       acc_gen;
  spb_prof_hdr_t                          acc_hdr;
  spb_prof_derived_t                      acc_derived;
  logic                                   acc_ok;
  spb_cause_e                             acc_cause;
  logic                                   commit_evt;
  logic [SLOT_W-1:0]                      commit_evt_slot;
  logic [GEN_W-1:0]                       commit_evt_gen;

  logic [NUM_REL_PORTS-1:0]               rel_valid;
  logic [NUM_REL_PORTS-1:0][COPY_W-1:0]   rel_copy;
  logic [NUM_ETAB_PORTS-1:0]              et_req_valid;
  logic [NUM_ETAB_PORTS-1:0]              et_req_ready;
  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]  et_req_copy;
  logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr;
  logic [NUM_ETAB_PORTS-1:0]              et_rsp_valid;
  spb_etab_word_t [NUM_ETAB_PORTS-1:0]    et_rsp_data;

  spb_ctrl #(
    .HAS_RINGS(HAS_RINGS)
  ) u_ctrl (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_pstrb       (apb_pstrb),
    .apb_pprot       (apb_pprot),
    .apb_pready      (apb_pready),
    .apb_prdata      (apb_prdata),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq),
    .ctrl_enable     (ctrl_enable),
    .irq_evt         (irq_evt),
    .abort_valid     (regs_abort_valid),
    .abort_ring      (regs_abort_ring),
    .abort_tag       (regs_abort_tag),
    .accepted_inc    (accepted_inc),
    .completed_inc   (completed_inc),
    .error_info_valid(error_info_valid),
    .error_info      (error_info),
    .io_idle         (1'b1),
    .ring_rbus_req   (ring_rbus_req),
    .ring_rbus_rsp   (ring_rbus_rsp),
    .acc_valid       (acc_valid),
    .acc_ready       (acc_ready),
    .acc_slot        (acc_slot),
    .acc_op          (acc_op),
    .acc_copy        (acc_copy),
    .acc_gen         (acc_gen),
    .acc_hdr         (acc_hdr),
    .acc_derived     (acc_derived),
    .acc_ok          (acc_ok),
    .acc_cause       (acc_cause),
    .commit_evt      (commit_evt),
    .commit_evt_slot (commit_evt_slot),
    .commit_evt_gen  (commit_evt_gen),
    .rel_valid       (rel_valid),
    .rel_copy        (rel_copy),
    .et_req_valid    (et_req_valid),
    .et_req_ready    (et_req_ready),
    .et_req_copy     (et_req_copy),
    .et_req_addr     (et_req_addr),
    .et_rsp_valid    (et_rsp_valid),
    .et_rsp_data     (et_rsp_data)
  );

  // ---------------------------------------------------------------------------
  // Burst input, HARQ and output packets
  // ---------------------------------------------------------------------------
  logic                                core_job_valid;
  logic                                core_job_ready;
  spb_job_t                            core_job;
  spb_prof_hdr_t                       core_job_hdr;
  spb_prof_derived_t                   core_job_derived;
  logic                                core_llr_valid;
  logic                                core_llr_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data;
  logic                                core_llr_last;
  logic                                core_llr_abort;
  spb_cause_e                          core_llr_cause;
  logic                                core_res_valid;
  logic                                core_res_ready;
  spb_job_t                            core_res_job;
  spb_status_e                         core_res_status;
  logic [ITER_W-1:0]                   core_res_iters;
  spb_cause_e                          core_res_cause;
  logic [LLR_CNT_W-1:0]                core_res_bits;
  logic                                core_out_valid;
  logic                                core_out_ready;
  logic [AXIS_DW-1:0]                  core_out_data;
  logic                                core_out_last;
  logic                                core_abort_valid;
  logic [SEQ_W-1:0]                    core_abort_seq;

  spb_inline_io u_io (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .enable          (ctrl_enable),
    .axis_in_tdata   (axis_in_tdata),
    .axis_in_tuser   (axis_in_tuser),
    .axis_in_tlast   (axis_in_tlast),
    .axis_in_tvalid  (axis_in_tvalid),
    .axis_in_tready  (axis_in_tready),
    .axis_out_tdata  (axis_out_tdata),
    .axis_out_tlast  (axis_out_tlast),
    .axis_out_tvalid (axis_out_tvalid),
    .axis_out_tready (axis_out_tready),
    .acc_valid       (acc_valid),
    .acc_ready       (acc_ready),
    .acc_slot        (acc_slot),
    .acc_op          (acc_op),
    .acc_copy        (acc_copy),
    .acc_gen         (acc_gen),
    .acc_hdr         (acc_hdr),
    .acc_derived     (acc_derived),
    .acc_ok          (acc_ok),
    .acc_cause       (acc_cause),
    .commit_evt      (commit_evt),
    .commit_evt_slot (commit_evt_slot),
    .commit_evt_gen  (commit_evt_gen),
    .core_job_valid  (core_job_valid),
    .core_job_ready  (core_job_ready),
    .core_job        (core_job),
    .core_job_hdr    (core_job_hdr),
    .core_job_derived(core_job_derived),
    .core_llr_valid  (core_llr_valid),
    .core_llr_ready  (core_llr_ready),
    .core_llr_data   (core_llr_data),
    .core_llr_last   (core_llr_last),
    .core_llr_abort  (core_llr_abort),
    .core_llr_cause  (core_llr_cause),
    .core_res_valid  (core_res_valid),
    .core_res_ready  (core_res_ready),
    .core_res_job    (core_res_job),
    .core_res_status (core_res_status),
    .core_res_iters  (core_res_iters),
    .core_res_cause  (core_res_cause),
    .core_res_bits   (core_res_bits),
    .core_out_valid  (core_out_valid),
    .core_out_ready  (core_out_ready),
    .core_out_data   (core_out_data),
    .core_out_last   (core_out_last),
    .abort_valid     (regs_abort_valid),
    .core_abort_valid(core_abort_valid),
    .core_abort_seq  (core_abort_seq),
    .irq_evt         (irq_evt),
    .accepted_inc    (accepted_inc),
    .completed_inc   (completed_inc)
  );

  // ---------------------------------------------------------------------------
  // Decoder core
  // ---------------------------------------------------------------------------
  spb_dec_core u_dec_core (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .job_valid    (core_job_valid),
    .job_ready    (core_job_ready),
    .job          (core_job),
    .job_hdr      (core_job_hdr),
    .job_der      (core_job_derived),
    .llr_valid    (core_llr_valid),
    .llr_ready    (core_llr_ready),
    .llr_data     (core_llr_data),
    .llr_last     (core_llr_last),
    .llr_abort    (core_llr_abort),
    .llr_cause    (core_llr_cause),
    .et_req_valid (et_req_valid[NUM_DEC_SLOTS-1:0]),
    .et_req_ready (et_req_ready[NUM_DEC_SLOTS-1:0]),
    .et_req_copy  (et_req_copy[NUM_DEC_SLOTS-1:0]),
    .et_req_addr  (et_req_addr[NUM_DEC_SLOTS-1:0]),
    .et_rsp_valid (et_rsp_valid[NUM_DEC_SLOTS-1:0]),
    .et_rsp_data  (et_rsp_data[NUM_DEC_SLOTS-1:0]),
    .rel_valid    (rel_valid[0]),
    .rel_copy     (rel_copy[0]),
    .abort_valid  (core_abort_valid),
    .abort_seq    (core_abort_seq),
    .res_valid    (core_res_valid),
    .res_ready    (core_res_ready),
    .res_job      (core_res_job),
    .res_status   (core_res_status),
    .res_iters    (core_res_iters),
    .res_cause    (core_res_cause),
    .res_info_bits(core_res_bits),
    .bits_valid   (core_out_valid),
    .bits_ready   (core_out_ready),
    .bits_data    (core_out_data),
    .bits_last    (core_out_last)
  );

  // Encoder ports of the profile manager stay idle in this build
  assign et_req_valid[NUM_ETAB_PORTS-1] = 1'b0;
  assign et_req_copy[NUM_ETAB_PORTS-1]  = '0;
  assign et_req_addr[NUM_ETAB_PORTS-1]  = '0;
  assign rel_valid[1]                   = 1'b0;
  assign rel_copy[1]                    = '0;

  // Rings are Offload only, and so are AXI errors
  assign ring_rbus_rsp    = '0;
  assign error_info_valid = 1'b0;
  assign error_info       = '0;

endmodule
