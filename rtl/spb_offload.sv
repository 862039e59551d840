// =============================================================================
// spb_offload.sv : Offload build top, codec with AXI4 manager
// =============================================================================

module spb_offload
  import spb_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // APB4 subordinate
  input  logic                   apb_psel,
  input  logic                   apb_penable,
  input  logic                   apb_pwrite,
  input  logic [APB_AW-1:0]      apb_paddr,
  input  logic [31:0]            apb_pwdata,
  input  logic [3:0]             apb_pstrb,
  input  logic [2:0]             apb_pprot,
  output logic                   apb_pready,
  output logic [31:0]            apb_prdata,
  output logic                   apb_pslverr,

  // AXI4 manager, write address
  output logic [AXI_IDW-1:0]     axi_awid,
  output logic [AXI_AW-1:0]      axi_awaddr,
  output logic [7:0]             axi_awlen,
  output logic [2:0]             axi_awsize,
  output logic [1:0]             axi_awburst,
  output logic [3:0]             axi_awcache,
  output logic [2:0]             axi_awprot,
  output logic                   axi_awvalid,
  input  logic                   axi_awready,

  // Write data
  output logic [AXI_DW-1:0]      axi_wdata,
  output logic [AXI_DW/8-1:0]    axi_wstrb,
  output logic                   axi_wlast,
  output logic                   axi_wvalid,
  input  logic                   axi_wready,

  // Write response
  input  logic [AXI_IDW-1:0]     axi_bid,
  input  logic [1:0]             axi_bresp,
  input  logic                   axi_bvalid,
  output logic                   axi_bready,

  // Read address
  output logic [AXI_IDW-1:0]     axi_arid,
  output logic [AXI_AW-1:0]      axi_araddr,
  output logic [7:0]             axi_arlen,
  output logic [2:0]             axi_arsize,
  output logic [1:0]             axi_arburst,
  output logic [3:0]             axi_arcache,
  output logic [2:0]             axi_arprot,
  output logic                   axi_arvalid,
  input  logic                   axi_arready,

  // Read data
  input  logic [AXI_IDW-1:0]     axi_rid,
  input  logic [AXI_DW-1:0]      axi_rdata,
  input  logic [1:0]             axi_rresp,
  input  logic                   axi_rlast,
  input  logic                   axi_rvalid,
  output logic                   axi_rready,

  output logic                   irq
);

  localparam bit HAS_RINGS = 1'b1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  spb_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers and profiles
  // ---------------------------------------------------------------------------
  logic                                   ctrl_enable;
  logic [IRQ_W-1:0]                       irq_evt;
  logic [NUM_SLOTS-1:0]                   shadow_free_evt;
  logic [NUM_SLOTS-1:0]                   validate_done_evt;
  logic                                   regs_abort_valid;
  logic [RING_W-1:0]                      regs_abort_ring;
  logic [TAG_W-1:0]                       regs_abort_tag;
  logic                                   accepted_inc;
  logic                                   completed_inc;
  logic                                   error_info_valid;
  logic [4:0]                             error_info;
  logic [7:0]                             jobs_in_flight;
  logic                                   core_idle;
  logic                                   prof_idle;
  spb_rbus_req_t                          prof_rbus_req;
  spb_rbus_rsp_t                          prof_rbus_rsp;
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

  logic [NUM_REL_PORTS-1:0]               rel_valid;
  logic [NUM_REL_PORTS-1:0][COPY_W-1:0]   rel_copy;
  logic [NUM_ETAB_PORTS-1:0]              et_req_valid;
  logic [NUM_ETAB_PORTS-1:0]              et_req_ready;
  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]  et_req_copy;
  logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr;
  logic [NUM_ETAB_PORTS-1:0]              et_rsp_valid;
  spb_etab_word_t [NUM_ETAB_PORTS-1:0]    et_rsp_data;

  spb_regs #(
    .HAS_RINGS (HAS_RINGS)
  ) u_regs (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_pready        (apb_pready),
    .apb_prdata        (apb_prdata),
    .apb_pslverr       (apb_pslverr),
    .ctrl_enable       (ctrl_enable),
    .status_in_flight  (jobs_in_flight),
    .status_idle       (core_idle && prof_idle),
    .irq_evt           (irq_evt),
    .shadow_free_evt   (shadow_free_evt),
    .validate_done_evt (validate_done_evt),
    .irq               (irq),
    .abort_valid       (regs_abort_valid),
    .abort_ring        (regs_abort_ring),
    .abort_tag         (regs_abort_tag),
    .accepted_inc      (accepted_inc),
    .completed_inc     (completed_inc),
    .error_info_valid  (error_info_valid),
    .error_info        (error_info),
    .prof_rbus_req     (prof_rbus_req),
    .prof_rbus_rsp     (prof_rbus_rsp),
    .ring_rbus_req     (ring_rbus_req),
    .ring_rbus_rsp     (ring_rbus_rsp)
  );

  spb_profile_mgr u_profile_mgr (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .rbus_req          (prof_rbus_req),
    .rbus_rsp          (prof_rbus_rsp),
    .acc_valid         (acc_valid),
    .acc_ready         (acc_ready),
    .acc_slot          (acc_slot),
    .acc_op            (acc_op),
    .acc_copy          (acc_copy),
    .acc_gen           (acc_gen),
    .acc_hdr           (acc_hdr),
    .acc_derived       (acc_derived),
    .acc_ok            (acc_ok),
    .acc_cause         (acc_cause),
    .rel_valid         (rel_valid),
    .rel_copy          (rel_copy),
    .et_req_valid      (et_req_valid),
    .et_req_ready      (et_req_ready),
    .et_req_copy       (et_req_copy),
    .et_req_addr       (et_req_addr),
    .et_rsp_valid      (et_rsp_valid),
    .et_rsp_data       (et_rsp_data),
    .shadow_free_evt   (shadow_free_evt),
    .validate_done_evt (validate_done_evt),
    .idle              (prof_idle)
  );

  // Job path not yet connected
  assign acc_valid        = 1'b0;
  assign acc_slot         = '0;
  assign acc_op           = OP_DECODE;
  assign rel_valid        = '0;
  assign rel_copy         = '0;
  assign et_req_valid     = '0;
  assign et_req_copy      = '0;
  assign et_req_addr      = '0;
  assign irq_evt          = '0;
  assign accepted_inc     = 1'b0;
  assign completed_inc    = 1'b0;
  assign error_info_valid = 1'b0;
  assign error_info       = '0;
  assign jobs_in_flight   = '0;
  assign core_idle        = 1'b1;
  assign ring_rbus_rsp    = '{ready: ring_rbus_req.valid, rdata: '0, err: 1'b1};
  assign axi_awid = '0;
  assign axi_awaddr = '0;
  assign axi_awlen = '0;
  assign axi_awsize = '0;
  assign axi_awburst = '0;
  assign axi_awcache = '0;
  assign axi_awprot = '0;
  assign axi_awvalid = 1'b0;
  assign axi_wdata = '0;
  assign axi_wstrb = '0;
  assign axi_wlast = 1'b0;
  assign axi_wvalid = 1'b0;
  assign axi_bready = 1'b0;
  assign axi_arid = '0;
  assign axi_araddr = '0;
  assign axi_arlen = '0;
  assign axi_arsize = '0;
  assign axi_arburst = '0;
  assign axi_arcache = '0;
  assign axi_arprot = '0;
  assign axi_arvalid = 1'b0;
  assign axi_rready = 1'b0;

endmodule
