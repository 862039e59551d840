// =============================================================================
// tb_sym_former.sv : symbol former testbench top
// =============================================================================

module tb_sym_former
  import spb_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,

  input  logic               frame_valid,
  output logic               frame_ready,
  input  logic [FRAME_W-1:0] frame_id,
  input  logic               frame_gf256,
  input  logic [POLY_W-1:0]  frame_poly,
  input  logic [NM_W-1:0]    frame_nm,
  input  logic [COST_W-1:0]  frame_offset,
  input  logic [COL_W-1:0]   frame_n,

  input  logic               llr_valid,
  output logic               llr_ready,
  input  logic [AXIS_DW-1:0] llr_data,
  input  logic               llr_last,
  input  logic               llr_abort,

  output logic               inv_valid,
  input  logic               inv_ready,
  output logic [FRAME_W-1:0] inv_frame,
  output logic [SYM_W-1:0]   inv_sym,
  output logic [SYM_W-1:0]   inv_value,
  output logic               inv_last,

  output logic               msg_valid,
  input  logic               msg_ready,
  output logic [FRAME_W-1:0] msg_frame,
  output logic [COL_W-1:0]   msg_col,
  output logic [MSG_W-1:0]   msg_data,
  output logic [SYM_W-1:0]   msg_best,

  output logic               done_valid,
  input  logic               done_ready,
  output logic [FRAME_W-1:0] done_frame,
  output logic               done_abort,
  output logic               done_bad_poly
);

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat_t;

  spb_msg_t msg_struct;

  spb_sym_former u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_valid   (frame_valid),
    .frame_ready   (frame_ready),
    .frame_id      (frame_id),
    .frame_gf256   (frame_gf256),
    .frame_poly    (frame_poly),
    .frame_nm      (frame_nm),
    .frame_offset  (frame_offset),
    .frame_n       (frame_n),
    .llr_valid     (llr_valid),
    .llr_ready     (llr_ready),
    .llr_data      (beat_t'(llr_data)),
    .llr_last      (llr_last),
    .llr_abort     (llr_abort),
    .inv_valid     (inv_valid),
    .inv_ready     (inv_ready),
    .inv_frame     (inv_frame),
    .inv_sym       (inv_sym),
    .inv_value     (inv_value),
    .inv_last      (inv_last),
    .msg_valid     (msg_valid),
    .msg_ready     (msg_ready),
    .msg_frame     (msg_frame),
    .msg_col       (msg_col),
    .msg_data      (msg_struct),
    .msg_best      (msg_best),
    .done_valid    (done_valid),
    .done_ready    (done_ready),
    .done_frame    (done_frame),
    .done_abort    (done_abort),
    .done_bad_poly (done_bad_poly)
  );

  assign msg_data = msg_struct;

endmodule
