// =============================================================================
// spb_ctrl.sv : register block, profile manager and job count
// =============================================================================

module spb_ctrl
  import spb_pkg::*;
#(
  parameter bit HAS_RINGS = 1'b1
) (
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
  output logic              irq,

  // Control and events
  output logic              ctrl_enable,
  input  logic [ IRQ_W-1:0] irq_evt,
  output logic              abort_valid,
  output logic [RING_W-1:0] abort_ring,
  output logic [ TAG_W-1:0] abort_tag,
  input  logic              accepted_inc,
  input  logic              completed_inc,
  input  logic              error_info_valid,
  input  logic [       4:0] error_info,
  input  logic              io_idle,

  // Ring register bus
  output spb_rbus_req_t ring_rbus_req,
  input  spb_rbus_rsp_t ring_rbus_rsp,

  // Job acceptance
  input  logic                           acc_valid,
  output logic                           acc_ready,
  input  logic              [SLOT_W-1:0] acc_slot,
  input  spb_op_e                        acc_op,
  output logic              [COPY_W-1:0] acc_copy,
  output logic              [ GEN_W-1:0] acc_gen,
  output spb_prof_hdr_t                  acc_hdr,
  output spb_prof_derived_t              acc_derived,
  output logic                           acc_ok,
  output spb_cause_e                     acc_cause,

  // Slot commits
  output logic              commit_evt,
  output logic [SLOT_W-1:0] commit_evt_slot,
  output logic [ GEN_W-1:0] commit_evt_gen,

  // Profile release and edge tables
  input  logic           [ NUM_REL_PORTS-1:0]              rel_valid,
  input  logic           [ NUM_REL_PORTS-1:0][ COPY_W-1:0] rel_copy,
  input  logic           [NUM_ETAB_PORTS-1:0]              et_req_valid,
  output logic           [NUM_ETAB_PORTS-1:0]              et_req_ready,
  input  logic           [NUM_ETAB_PORTS-1:0][ COPY_W-1:0] et_req_copy,
  input  logic           [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr,
  output logic           [NUM_ETAB_PORTS-1:0]              et_rsp_valid,
  output spb_etab_word_t [NUM_ETAB_PORTS-1:0]              et_rsp_data
);

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] shadow_free_evt;
  logic [NUM_SLOTS-1:0] validate_done_evt;
  logic [7:0]           jobs_in_flight_q;
  logic                 core_idle;
  logic                 prof_idle;
  spb_rbus_req_t        prof_rbus_req;
  spb_rbus_rsp_t        prof_rbus_rsp;

  spb_regs #(
    .HAS_RINGS(HAS_RINGS)
  ) u_regs (
    .clk              (clk),
    .rst_n            (rst_n),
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
    .status_in_flight (jobs_in_flight_q),
    .status_idle      (core_idle && prof_idle && io_idle),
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

  // ---------------------------------------------------------------------------
  // Profile manager
  // ---------------------------------------------------------------------------
  spb_profile_mgr u_profile_mgr (
    .clk              (clk),
    .rst_n            (rst_n),
    .rbus_req         (prof_rbus_req),
    .rbus_rsp         (prof_rbus_rsp),
    .acc_valid        (acc_valid),
    .acc_ready        (acc_ready),
    .acc_slot         (acc_slot),
    .acc_op           (acc_op),
    .acc_copy         (acc_copy),
    .acc_gen          (acc_gen),
    .acc_hdr          (acc_hdr),
    .acc_derived      (acc_derived),
    .acc_ok           (acc_ok),
    .acc_cause        (acc_cause),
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

  // ---------------------------------------------------------------------------
  // Jobs in flight
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_in_flight_q <= '0;
    end else if (accepted_inc != completed_inc) begin
      jobs_in_flight_q <= accepted_inc ? jobs_in_flight_q + 8'd1 : jobs_in_flight_q - 8'd1;
    end
  end

  assign core_idle = (jobs_in_flight_q == '0);

endmodule
