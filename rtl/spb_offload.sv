// =============================================================================
// spb_offload.sv : Offload build top, codec with AXI4 manager
// =============================================================================

module spb_offload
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

  // AXI4 manager, write address
  output logic [AXI_IDW-1:0] axi_awid,
  output logic [ AXI_AW-1:0] axi_awaddr,
  output logic [        7:0] axi_awlen,
  output logic [        2:0] axi_awsize,
  output logic [        1:0] axi_awburst,
  output logic [        3:0] axi_awcache,
  output logic [        2:0] axi_awprot,
  output logic               axi_awvalid,
  input  logic               axi_awready,

  // Write data
  output logic [  AXI_DW-1:0] axi_wdata,
  output logic [AXI_DW/8-1:0] axi_wstrb,
  output logic                axi_wlast,
  output logic                axi_wvalid,
  input  logic                axi_wready,

  // Write response
  input  logic [AXI_IDW-1:0] axi_bid,
  input  logic [        1:0] axi_bresp,
  input  logic               axi_bvalid,
  output logic               axi_bready,

  // Read address
  output logic [AXI_IDW-1:0] axi_arid,
  output logic [ AXI_AW-1:0] axi_araddr,
  output logic [        7:0] axi_arlen,
  output logic [        2:0] axi_arsize,
  output logic [        1:0] axi_arburst,
  output logic [        3:0] axi_arcache,
  output logic [        2:0] axi_arprot,
  output logic               axi_arvalid,
  input  logic               axi_arready,

  // Read data
  input  logic [AXI_IDW-1:0] axi_rid,
  input  logic [ AXI_DW-1:0] axi_rdata,
  input  logic [        1:0] axi_rresp,
  input  logic               axi_rlast,
  input  logic               axi_rvalid,
  output logic               axi_rready,

  output logic irq
);

  localparam bit HAS_RINGS = 1'b1;

  // Profile manager ports
  localparam int REL_DEC = 0;
  localparam int REL_ENC = 1;
  localparam int ETAB_ENC = NUM_DEC_SLOTS;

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
  logic [RING_W-1:0]                      regs_abort_ring;
  logic [TAG_W-1:0]                       regs_abort_tag;
  logic                                   accepted_inc;
  logic                                   completed_inc;
  logic                                   error_info_valid;
  logic [4:0]                             error_info;
  logic                                   dma_idle;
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
    .io_idle         (dma_idle),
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
  // Rings, DMA, HARQ and completions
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

  spb_offload_io u_io (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .rst_async_n     (rst_n),
    .enable          (ctrl_enable),
    .dma_idle        (dma_idle),
    .rbus_req        (ring_rbus_req),
    .rbus_rsp        (ring_rbus_rsp),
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
    .abort_ring      (regs_abort_ring),
    .abort_tag       (regs_abort_tag),
    .core_abort_valid(core_abort_valid),
    .core_abort_seq  (core_abort_seq),
    .irq_evt         (irq_evt),
    .accepted_inc    (accepted_inc),
    .completed_inc   (completed_inc),
    .error_info_valid(error_info_valid),
    .error_info      (error_info),
    .axi_awid        (axi_awid),
    .axi_awaddr      (axi_awaddr),
    .axi_awlen       (axi_awlen),
    .axi_awsize      (axi_awsize),
    .axi_awburst     (axi_awburst),
    .axi_awcache     (axi_awcache),
    .axi_awprot      (axi_awprot),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_wdata       (axi_wdata),
    .axi_wstrb       (axi_wstrb),
    .axi_wlast       (axi_wlast),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_arid        (axi_arid),
    .axi_araddr      (axi_araddr),
    .axi_arlen       (axi_arlen),
    .axi_arsize      (axi_arsize),
    .axi_arburst     (axi_arburst),
    .axi_arcache     (axi_arcache),
    .axi_arprot      (axi_arprot),
    .axi_arvalid     (axi_arvalid),
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rdata       (axi_rdata),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Job router
  // ---------------------------------------------------------------------------
  logic                                dec_job_valid;
  logic                                dec_job_ready;
  spb_job_t                            dec_job;
  spb_prof_hdr_t                       dec_job_hdr;
  spb_prof_derived_t                   dec_job_der;
  logic                                dec_llr_valid;
  logic                                dec_llr_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] dec_llr_data;
  logic                                dec_llr_last;
  logic                                dec_llr_abort;
  spb_cause_e                          dec_llr_cause;
  logic                                dec_abort_valid;
  logic [SEQ_W-1:0]                    dec_abort_seq;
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

  spb_job_router u_router (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .core_job_valid   (core_job_valid),
    .core_job_ready   (core_job_ready),
    .core_job         (core_job),
    .core_job_hdr     (core_job_hdr),
    .core_job_derived (core_job_derived),
    .core_llr_valid   (core_llr_valid),
    .core_llr_ready   (core_llr_ready),
    .core_llr_data    (core_llr_data),
    .core_llr_last    (core_llr_last),
    .core_llr_abort   (core_llr_abort),
    .core_llr_cause   (core_llr_cause),
    .core_res_valid   (core_res_valid),
    .core_res_ready   (core_res_ready),
    .core_res_job     (core_res_job),
    .core_res_status  (core_res_status),
    .core_res_iters   (core_res_iters),
    .core_res_cause   (core_res_cause),
    .core_res_bits    (core_res_bits),
    .core_out_valid   (core_out_valid),
    .core_out_ready   (core_out_ready),
    .core_out_data    (core_out_data),
    .core_out_last    (core_out_last),
    .core_abort_valid (core_abort_valid),
    .core_abort_seq   (core_abort_seq),
    .dec_job_valid    (dec_job_valid),
    .dec_job_ready    (dec_job_ready),
    .dec_job          (dec_job),
    .dec_job_hdr      (dec_job_hdr),
    .dec_job_der      (dec_job_der),
    .dec_llr_valid    (dec_llr_valid),
    .dec_llr_ready    (dec_llr_ready),
    .dec_llr_data     (dec_llr_data),
    .dec_llr_last     (dec_llr_last),
    .dec_llr_abort    (dec_llr_abort),
    .dec_llr_cause    (dec_llr_cause),
    .dec_abort_valid  (dec_abort_valid),
    .dec_abort_seq    (dec_abort_seq),
    .dec_res_valid    (dec_res_valid),
    .dec_res_ready    (dec_res_ready),
    .dec_res_job      (dec_res_job),
    .dec_res_status   (dec_res_status),
    .dec_res_iters    (dec_res_iters),
    .dec_res_cause    (dec_res_cause),
    .dec_res_info_bits(dec_res_info_bits),
    .dec_bits_valid   (dec_bits_valid),
    .dec_bits_ready   (dec_bits_ready),
    .dec_bits_data    (dec_bits_data),
    .dec_bits_last    (dec_bits_last),
    .enc_job_valid    (enc_job_valid),
    .enc_job_ready    (enc_job_ready),
    .enc_job          (enc_job),
    .enc_job_hdr      (enc_job_hdr),
    .enc_job_derived  (enc_job_derived),
    .enc_info_valid   (enc_info_valid),
    .enc_info_ready   (enc_info_ready),
    .enc_info_data    (enc_info_data),
    .enc_info_last    (enc_info_last),
    .enc_cw_valid     (enc_cw_valid),
    .enc_cw_ready     (enc_cw_ready),
    .enc_cw_data      (enc_cw_data),
    .enc_cw_last      (enc_cw_last),
    .enc_done_valid   (enc_done_valid),
    .enc_done_ready   (enc_done_ready),
    .enc_done_cpl     (enc_done_cpl)
  );

  // ---------------------------------------------------------------------------
  // Decoder core
  // ---------------------------------------------------------------------------
  spb_dec_core u_dec_core (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .job_valid    (dec_job_valid),
    .job_ready    (dec_job_ready),
    .job          (dec_job),
    .job_hdr      (dec_job_hdr),
    .job_der      (dec_job_der),
    .llr_valid    (dec_llr_valid),
    .llr_ready    (dec_llr_ready),
    .llr_data     (dec_llr_data),
    .llr_last     (dec_llr_last),
    .llr_abort    (dec_llr_abort),
    .llr_cause    (dec_llr_cause),
    .et_req_valid (et_req_valid[NUM_DEC_SLOTS-1:0]),
    .et_req_ready (et_req_ready[NUM_DEC_SLOTS-1:0]),
    .et_req_copy  (et_req_copy[NUM_DEC_SLOTS-1:0]),
    .et_req_addr  (et_req_addr[NUM_DEC_SLOTS-1:0]),
    .et_rsp_valid (et_rsp_valid[NUM_DEC_SLOTS-1:0]),
    .et_rsp_data  (et_rsp_data[NUM_DEC_SLOTS-1:0]),
    .rel_valid    (rel_valid[REL_DEC]),
    .rel_copy     (rel_copy[REL_DEC]),
    .abort_valid  (dec_abort_valid),
    .abort_seq    (dec_abort_seq),
    .res_valid    (dec_res_valid),
    .res_ready    (dec_res_ready),
    .res_job      (dec_res_job),
    .res_status   (dec_res_status),
    .res_iters    (dec_res_iters),
    .res_cause    (dec_res_cause),
    .res_info_bits(dec_res_info_bits),
    .bits_valid   (dec_bits_valid),
    .bits_ready   (dec_bits_ready),
    .bits_data    (dec_bits_data),
    .bits_last    (dec_bits_last)
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  spb_encoder u_encoder (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .job_valid   (enc_job_valid),
    .job_ready   (enc_job_ready),
    .job         (enc_job),
    .job_hdr     (enc_job_hdr),
    .job_derived (enc_job_derived),
    .info_valid  (enc_info_valid),
    .info_ready  (enc_info_ready),
    .info_data   (enc_info_data),
    .info_last   (enc_info_last),
    .et_req_valid(et_req_valid[ETAB_ENC]),
    .et_req_ready(et_req_ready[ETAB_ENC]),
    .et_req_copy (et_req_copy[ETAB_ENC]),
    .et_req_addr (et_req_addr[ETAB_ENC]),
    .et_rsp_valid(et_rsp_valid[ETAB_ENC]),
    .et_rsp_data (et_rsp_data[ETAB_ENC]),
    .rel_valid   (rel_valid[REL_ENC]),
    .rel_copy    (rel_copy[REL_ENC]),
    .cw_valid    (enc_cw_valid),
    .cw_ready    (enc_cw_ready),
    .cw_data     (enc_cw_data),
    .cw_last     (enc_cw_last),
    .done_valid  (enc_done_valid),
    .done_ready  (enc_done_ready),
    .done_cpl    (enc_done_cpl)
  );

endmodule
