// =============================================================================
// spb_sym_former.sv : symbol former, channel messages of a frame
// =============================================================================

// The table build and the inverse pairs of a frame run beside its LLR stream,
// so they add nothing to the staging time. The done report follows both.
module spb_sym_former
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame start
  input  logic               frame_valid,
  output logic               frame_ready,
  input  logic [FRAME_W-1:0] frame_id,
  input  logic               frame_gf256,
  input  logic [ POLY_W-1:0] frame_poly,
  input  logic [   NM_W-1:0] frame_nm,
  input  logic [ COST_W-1:0] frame_offset,
  input  logic [  COL_W-1:0] frame_n,

  // Combined LLRs in codeword order
  input  logic                                llr_valid,
  output logic                                llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                llr_last,
  input  logic                                llr_abort,

  // Inverse table of the frame
  output logic               inv_valid,
  input  logic               inv_ready,
  output logic [FRAME_W-1:0] inv_frame,
  output logic [  SYM_W-1:0] inv_sym,
  output logic [  SYM_W-1:0] inv_value,
  output logic               inv_last,

  // Channel messages
  output logic                   msg_valid,
  input  logic                   msg_ready,
  output logic     [FRAME_W-1:0] msg_frame,
  output logic     [  COL_W-1:0] msg_col,
  output spb_msg_t               msg_data,
  output logic     [  SYM_W-1:0] msg_best,

  // Frame done
  output logic               done_valid,
  input  logic               done_ready,
  output logic [FRAME_W-1:0] done_frame,
  output logic               done_abort,
  output logic               done_bad_poly
);

  // ---------------------------------------------------------------------------
  // Frame control, message queue and done reports
  // ---------------------------------------------------------------------------
  logic                               frame_fire;
  logic                               front_frame_ready;
  logic                               tables_build_ready;
  logic                               input_busy;
  logic                               input_abort;
  logic                               tables_valid;
  logic                               tables_gf256;
  logic                               tables_primitive;
  logic                               lookup_valid;
  logic                               lookup_ready;
  logic            [SYM_W-1:0]        inv_next_q;
  logic                               sym_valid;
  logic                               sym_ready;
  spb_former_sym_t                    sym;
  logic            [FORMER_LANES-1:0] lane_load_ready;
  logic            [FORMER_LANES-1:0] lane_load_valid;
  logic            [FORMER_LANES-1:0] lane_msg_valid;
  logic            [FORMER_LANES-1:0] lane_msg_grant;
  spb_former_out_t [FORMER_LANES-1:0] lane_msg_data;

  spb_former_collect u_collect (
    .clk               (clk),
    .rst_n             (rst_n),
    .frame_valid       (frame_valid),
    .frame_ready       (frame_ready),
    .frame_fire        (frame_fire),
    .frame_id          (frame_id),
    .frame_n           (frame_n),
    .front_frame_ready (front_frame_ready),
    .tables_build_ready(tables_build_ready),
    .input_busy        (input_busy),
    .input_abort       (input_abort),
    .tables_valid      (tables_valid),
    .tables_gf256      (tables_gf256),
    .tables_primitive  (tables_primitive),
    .lookup_valid      (lookup_valid),
    .lookup_ready      (lookup_ready),
    .inv_next_q        (inv_next_q),
    .inv_valid         (inv_valid),
    .inv_ready         (inv_ready),
    .inv_sym           (inv_sym),
    .inv_frame         (inv_frame),
    .inv_last          (inv_last),
    .sym_valid         (sym_valid),
    .sym_ready         (sym_ready),
    .lane_load_ready   (lane_load_ready),
    .lane_load_valid   (lane_load_valid),
    .lane_msg_valid    (lane_msg_valid),
    .lane_msg_grant    (lane_msg_grant),
    .lane_msg_data     (lane_msg_data),
    .msg_valid         (msg_valid),
    .msg_ready         (msg_ready),
    .msg_frame         (msg_frame),
    .msg_col           (msg_col),
    .msg_data          (msg_data),
    .msg_best          (msg_best),
    .done_valid        (done_valid),
    .done_ready        (done_ready),
    .done_frame        (done_frame),
    .done_abort        (done_abort),
    .done_bad_poly     (done_bad_poly)
  );

  // ---------------------------------------------------------------------------
  // GF tables
  // ---------------------------------------------------------------------------
  spb_gf_tables u_tables (
    .clk             (clk),
    .rst_n           (rst_n),
    .build_valid     (frame_fire),
    .build_ready     (tables_build_ready),
    .build_gf256     (frame_gf256),
    .build_poly      (frame_poly),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .lookup_sym      (inv_next_q),
    .lookup_rsp_valid(inv_valid),
    .lookup_rsp_ready(inv_ready),
    .lookup_rsp_sym  (inv_sym),
    .lookup_rsp_inv  (inv_value),
    .tables_valid    (tables_valid),
    .tables_gf256    (tables_gf256),
    .tables_primitive(tables_primitive)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  spb_former_front u_front (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_valid (frame_fire),
    .frame_ready (front_frame_ready),
    .frame_id    (frame_id),
    .frame_gf256 (frame_gf256),
    .frame_nm    (frame_nm),
    .frame_offset(frame_offset),
    .frame_n     (frame_n),
    .llr_valid   (llr_valid),
    .llr_ready   (llr_ready),
    .llr_data    (llr_data),
    .llr_last    (llr_last),
    .llr_abort   (llr_abort),
    .sym_valid   (sym_valid),
    .sym_ready   (sym_ready),
    .sym         (sym),
    .input_busy  (input_busy),
    .input_abort (input_abort)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < FORMER_LANES; l++) begin : g_lane
    spb_former_lane u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(lane_load_valid[l]),
      .load_ready(lane_load_ready[l]),
      .load_sym  (sym),
      .msg_valid (lane_msg_valid[l]),
      .msg_grant (lane_msg_grant[l]),
      .msg_data  (lane_msg_data[l])
    );
  end

endmodule
