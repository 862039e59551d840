// =============================================================================
// tb_ring_fe.sv : Offload I/O testbench top for the ring tests
// =============================================================================

module tb_ring_fe
  import spb_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 enable,
  output logic                                 acc_valid,
  input  logic                                 acc_ready,
  output logic [SLOT_W-1:0]                    acc_slot,
  output logic                                 acc_op,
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
  input  logic [RING_W-1:0]                    abort_ring,
  input  logic [TAG_W-1:0]                     abort_tag,
  output logic                                 core_abort_valid,
  output logic [SEQ_W-1:0]                     core_abort_seq,
  output logic [IRQ_W-1:0]                     irq_evt,
  output logic                                 accepted_inc,
  output logic                                 completed_inc,
  output logic                                 error_info_valid,
  output logic [4:0]                           error_info,
  output logic [AXI_IDW-1:0]                   axi_awid,
  output logic [AXI_AW-1:0]                    axi_awaddr,
  output logic [7:0]                           axi_awlen,
  output logic [2:0]                           axi_awsize,
  output logic [1:0]                           axi_awburst,
  output logic [3:0]                           axi_awcache,
  output logic [2:0]                           axi_awprot,
  output logic                                 axi_awvalid,
  input  logic                                 axi_awready,
  output logic [AXI_DW-1:0]                    axi_wdata,
  output logic [AXI_DW/8-1:0]                  axi_wstrb,
  output logic                                 axi_wlast,
  output logic                                 axi_wvalid,
  input  logic                                 axi_wready,
  input  logic [AXI_IDW-1:0]                   axi_bid,
  input  logic [1:0]                           axi_bresp,
  input  logic                                 axi_bvalid,
  output logic                                 axi_bready,
  output logic [AXI_IDW-1:0]                   axi_arid,
  output logic [AXI_AW-1:0]                    axi_araddr,
  output logic [7:0]                           axi_arlen,
  output logic [2:0]                           axi_arsize,
  output logic [1:0]                           axi_arburst,
  output logic [3:0]                           axi_arcache,
  output logic [2:0]                           axi_arprot,
  output logic                                 axi_arvalid,
  input  logic                                 axi_arready,
  input  logic [AXI_IDW-1:0]                   axi_rid,
  input  logic [AXI_DW-1:0]                    axi_rdata,
  input  logic [1:0]                           axi_rresp,
  input  logic                                 axi_rlast,
  input  logic                                 axi_rvalid,
  output logic                                 axi_rready,
  input  logic                                 rbus_valid,
  input  logic                                 rbus_write,
  input  logic [APB_AW-1:0]                    rbus_addr,
  input  logic [31:0]                          rbus_wdata,
  output logic                                 rbus_ready,
  output logic [31:0]                          rbus_rdata,
  output logic                                 rbus_err
);

  spb_op_e                             acc_op_s;
  spb_job_t                            core_job_s;
  spb_prof_hdr_t                       core_job_hdr_s;
  spb_prof_derived_t                   core_job_derived_s;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data_s;
  spb_cause_e                          core_llr_cause_s;
  spb_rbus_req_t                       rbus_req;
  spb_rbus_rsp_t                       rbus_rsp;

  assign rbus_req.valid = rbus_valid;
  assign rbus_req.write = rbus_write;
  assign rbus_req.addr  = rbus_addr;
  assign rbus_req.wdata = rbus_wdata;
  assign rbus_ready     = rbus_rsp.ready;
  assign rbus_rdata     = rbus_rsp.rdata;
  assign rbus_err       = rbus_rsp.err;

  // The block's reset synchronizer, as in the Offload top
  logic rst_sync_n;

  spb_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n)
  );

  spb_offload_io u_dut (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .rst_async_n      (rst_n),
    .enable           (enable),
    .dma_idle         (),
    .acc_valid        (acc_valid),
    .acc_ready        (acc_ready),
    .acc_slot         (acc_slot),
    .acc_op           (acc_op_s),
    .acc_copy         (acc_copy),
    .acc_gen          (acc_gen),
    .acc_hdr          (spb_prof_hdr_t'(acc_hdr)),
    .acc_derived      (spb_prof_derived_t'(acc_derived)),
    .acc_ok           (acc_ok),
    .acc_cause        (spb_cause_e'(acc_cause)),
    .commit_evt      (commit_evt),
    .commit_evt_slot (commit_evt_slot),
    .commit_evt_gen  (commit_evt_gen),
    .core_job_valid   (core_job_valid),
    .core_job_ready   (core_job_ready),
    .core_job         (core_job_s),
    .core_job_hdr     (core_job_hdr_s),
    .core_job_derived (core_job_derived_s),
    .core_llr_valid   (core_llr_valid),
    .core_llr_ready   (core_llr_ready),
    .core_llr_data    (core_llr_data_s),
    .core_llr_last    (core_llr_last),
    .core_llr_abort   (core_llr_abort),
    .core_llr_cause   (core_llr_cause_s),
    .core_res_valid   (core_res_valid),
    .core_res_ready   (core_res_ready),
    .core_res_job     (spb_job_t'(core_res_job)),
    .core_res_status  (spb_status_e'(core_res_status)),
    .core_res_iters   (core_res_iters),
    .core_res_cause   (spb_cause_e'(core_res_cause)),
    .core_res_bits    (core_res_bits),
    .core_out_valid   (core_out_valid),
    .core_out_ready   (core_out_ready),
    .core_out_data    (core_out_data),
    .core_out_last    (core_out_last),
    .abort_valid      (abort_valid),
    .abort_ring       (abort_ring),
    .abort_tag        (abort_tag),
    .core_abort_valid (core_abort_valid),
    .core_abort_seq   (core_abort_seq),
    .irq_evt          (irq_evt),
    .accepted_inc     (accepted_inc),
    .completed_inc    (completed_inc),
    .error_info_valid (error_info_valid),
    .error_info       (error_info),
    .axi_awid         (axi_awid),
    .axi_awaddr       (axi_awaddr),
    .axi_awlen        (axi_awlen),
    .axi_awsize       (axi_awsize),
    .axi_awburst      (axi_awburst),
    .axi_awcache      (axi_awcache),
    .axi_awprot       (axi_awprot),
    .axi_awvalid      (axi_awvalid),
    .axi_awready      (axi_awready),
    .axi_wdata        (axi_wdata),
    .axi_wstrb        (axi_wstrb),
    .axi_wlast        (axi_wlast),
    .axi_wvalid       (axi_wvalid),
    .axi_wready       (axi_wready),
    .axi_bid          (axi_bid),
    .axi_bresp        (axi_bresp),
    .axi_bvalid       (axi_bvalid),
    .axi_bready       (axi_bready),
    .axi_arid         (axi_arid),
    .axi_araddr       (axi_araddr),
    .axi_arlen        (axi_arlen),
    .axi_arsize       (axi_arsize),
    .axi_arburst      (axi_arburst),
    .axi_arcache      (axi_arcache),
    .axi_arprot       (axi_arprot),
    .axi_arvalid      (axi_arvalid),
    .axi_arready      (axi_arready),
    .axi_rid          (axi_rid),
    .axi_rdata        (axi_rdata),
    .axi_rresp        (axi_rresp),
    .axi_rlast        (axi_rlast),
    .axi_rvalid       (axi_rvalid),
    .axi_rready       (axi_rready),
    .rbus_req         (rbus_req),
    .rbus_rsp         (rbus_rsp)
  );

  assign acc_op           = acc_op_s;
  assign core_job         = core_job_s;
  assign core_job_hdr     = core_job_hdr_s;
  assign core_job_derived = core_job_derived_s;
  assign core_llr_data    = core_llr_data_s;
  assign core_llr_cause   = core_llr_cause_s;

endmodule
