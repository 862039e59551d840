// =============================================================================
// tb_profile_mgr.sv : registers and profile manager under C++ control
// =============================================================================

// Two register blocks share the APB lines: the Offload one in front of the
// profile manager and an Inline one, selected on its own, with a stub behind
// its profile port.
module tb_profile_mgr
  import spb_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,

  // APB4
  input  logic                                      apb_psel,
  input  logic                                      apb_psel_inline,
  input  logic                                      apb_penable,
  input  logic                                      apb_pwrite,
  input  logic [APB_AW-1:0]                         apb_paddr,
  input  logic [31:0]                               apb_pwdata,
  input  logic [3:0]                                apb_pstrb,
  input  logic [2:0]                                apb_pprot,
  output logic                                      apb_pready,
  output logic [31:0]                               apb_prdata,
  output logic                                      apb_pslverr,
  output logic                                      apb_pready_inline,
  output logic [31:0]                               apb_prdata_inline,
  output logic                                      apb_pslverr_inline,

  // Register block ports
  output logic                                      ctrl_enable,
  input  logic [7:0]                                status_in_flight,
  input  logic                                      status_core_idle,
  input  logic [IRQ_W-1:0]                          irq_evt,
  output logic                                      irq,
  output logic                                      irq_inline,
  output logic                                      abort_valid,
  output logic [RING_W-1:0]                         abort_ring,
  output logic [TAG_W-1:0]                          abort_tag,
  input  logic                                      accepted_inc,
  input  logic                                      completed_inc,
  input  logic                                      error_info_valid,
  input  logic [4:0]                                error_info,

  // Ring register bus
  output logic                                      ring_req_valid,
  output logic                                      ring_req_write,
  output logic [APB_AW-1:0]                         ring_req_addr,
  output logic [31:0]                               ring_req_wdata,
  output logic                                      ring_req_valid_inline,
  output logic                                      inline_prof_valid,
  output logic                                      inline_ctrl_enable,
  output logic                                      inline_abort_valid,
  output logic [RING_W-1:0]                         inline_abort_ring,
  output logic [TAG_W-1:0]                          inline_abort_tag,
  input  logic                                      ring_rsp_ready,
  input  logic [31:0]                               ring_rsp_rdata,
  input  logic                                      ring_rsp_err,

  // Profile manager ports
  input  logic                                      acc_valid,
  output logic                                      acc_ready,
  input  logic [SLOT_W-1:0]                         acc_slot,
  input  logic                                      acc_op,
  output logic [COPY_W-1:0]                         acc_copy,
  output logic [GEN_W-1:0]                          acc_gen,
  output spb_prof_hdr_t                             acc_hdr,
  output spb_prof_derived_t                         acc_derived,
  output logic                                      acc_ok,
  output logic [CAUSE_W-1:0]                        acc_cause,
  input  logic [NUM_REL_PORTS-1:0]                  rel_valid,
  input  logic [NUM_REL_PORTS-1:0][COPY_W-1:0]      rel_copy,
  input  logic [NUM_ETAB_PORTS-1:0]                 et_req_valid,
  output logic [NUM_ETAB_PORTS-1:0]                 et_req_ready,
  input  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]     et_req_copy,
  input  logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0]    et_req_addr,
  output logic [NUM_ETAB_PORTS-1:0]                 et_rsp_valid,
  output spb_etab_word_t [NUM_ETAB_PORTS-1:0]       et_rsp_data,
  output logic [NUM_SLOTS-1:0]                      shadow_free_evt,
  output logic [NUM_SLOTS-1:0]                      validate_done_evt,
  output logic                                      commit_evt,
  output logic [SLOT_W-1:0]                         commit_evt_slot,
  output logic [GEN_W-1:0]                          commit_evt_gen,
  output logic                                      prof_idle,
  output logic                                      rst_sync_n
);

  spb_rbus_req_t prof_rbus_req;
  spb_rbus_rsp_t prof_rbus_rsp;
  spb_rbus_req_t ring_rbus_req;
  spb_rbus_rsp_t ring_rbus_rsp;
  spb_rbus_req_t inline_prof_req;
  spb_rbus_req_t inline_ring_req;
  spb_rbus_rsp_t inline_rsp;
  spb_cause_e    acc_cause_e;

  // The Inline block's profile port answers every request at once
  assign inline_rsp.ready = 1'b1;
  assign inline_rsp.rdata = '0;
  assign inline_rsp.err   = 1'b0;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  spb_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Offload register block and profile manager
  // ---------------------------------------------------------------------------
  assign ring_rbus_rsp.ready = ring_rsp_ready;
  assign ring_rbus_rsp.rdata = ring_rsp_rdata;
  assign ring_rbus_rsp.err   = ring_rsp_err;
  assign ring_req_valid      = ring_rbus_req.valid;
  assign ring_req_write      = ring_rbus_req.write;
  assign ring_req_addr       = ring_rbus_req.addr;
  assign ring_req_wdata      = ring_rbus_req.wdata;

  spb_regs #(
    .HAS_RINGS(1'b1)
  ) u_regs (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_pready       (apb_pready),
    .apb_prdata       (apb_prdata),
    .apb_pslverr      (apb_pslverr),
    .ctrl_enable      (ctrl_enable),
    .status_in_flight (status_in_flight),
    .status_idle      (status_core_idle && prof_idle),
    .irq_evt          (irq_evt),
    .shadow_free_evt  (shadow_free_evt),
    .validate_done_evt(validate_done_evt),
    .irq              (irq),
    .abort_valid      (abort_valid),
    .abort_ring       (abort_ring),
    .abort_tag        (abort_tag),
    .accepted_inc     (accepted_inc),
    .completed_inc    (completed_inc),
    .error_info_valid (error_info_valid),
    .error_info       (error_info),
    .prof_rbus_req    (prof_rbus_req),
    .prof_rbus_rsp    (prof_rbus_rsp),
    .ring_rbus_req    (ring_rbus_req),
    .ring_rbus_rsp    (ring_rbus_rsp)
  );

  spb_profile_mgr u_mgr (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .rbus_req         (prof_rbus_req),
    .rbus_rsp         (prof_rbus_rsp),
    .acc_valid        (acc_valid),
    .acc_ready        (acc_ready),
    .acc_slot         (acc_slot),
    .acc_op           (spb_op_e'(acc_op)),
    .acc_copy         (acc_copy),
    .acc_gen          (acc_gen),
    .acc_hdr          (acc_hdr),
    .acc_derived      (acc_derived),
    .acc_ok           (acc_ok),
    .acc_cause        (acc_cause_e),
    .rel_valid        (rel_valid),
    .rel_copy         (rel_copy),
    .et_req_valid     (et_req_valid),
    .et_req_ready     (et_req_ready),
    .et_req_copy      (et_req_copy),
    .et_req_addr      (et_req_addr),
    .et_rsp_valid     (et_rsp_valid),
    .et_rsp_data      (et_rsp_data),
    .shadow_free_evt  (shadow_free_evt),
    .validate_done_evt(validate_done_evt),
    .commit_evt       (commit_evt),
    .commit_evt_slot  (commit_evt_slot),
    .commit_evt_gen   (commit_evt_gen),
    .idle             (prof_idle)
  );

  assign acc_cause = acc_cause_e;

  // ---------------------------------------------------------------------------
  // Inline register block
  // ---------------------------------------------------------------------------
  spb_regs #(
    .HAS_RINGS(1'b0)
  ) u_regs_inline (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .apb_psel         (apb_psel_inline),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_pready       (apb_pready_inline),
    .apb_prdata       (apb_prdata_inline),
    .apb_pslverr      (apb_pslverr_inline),
    .ctrl_enable      (inline_ctrl_enable),
    .status_in_flight ('0),
    .status_idle      (1'b1),
    .irq_evt          ('0),
    .shadow_free_evt  ('0),
    .validate_done_evt('0),
    .irq              (irq_inline),
    .abort_valid      (inline_abort_valid),
    .abort_ring       (inline_abort_ring),
    .abort_tag        (inline_abort_tag),
    .accepted_inc     (1'b0),
    .completed_inc    (1'b0),
    .error_info_valid (1'b0),
    .error_info       ('0),
    .prof_rbus_req    (inline_prof_req),
    .prof_rbus_rsp    (inline_rsp),
    .ring_rbus_req    (inline_ring_req),
    .ring_rbus_rsp    (inline_rsp)
  );

  assign ring_req_valid_inline = inline_ring_req.valid;
  assign inline_prof_valid     = inline_prof_req.valid;

endmodule
