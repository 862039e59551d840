// =============================================================================
// spb_lane_links.sv : forks and frame settings between lane blocks
// =============================================================================

module spb_lane_links
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Settings of every frame
  input spb_engine_cfg_t [NUM_FRAMES-1:0]             frame_cfg,
  input logic            [NUM_FRAMES-1:0][POLY_W-1:0] frame_poly,

  // VN output to the multiply and the decision queue
  input  logic               u_valid,
  output logic               u_ready,
  input  logic [FRAME_W-1:0] u_frame,
  output logic [        1:0] u_fork_valid,
  input  logic [        1:0] u_fork_ready,
  output logic               u_gf256,
  output logic [ POLY_W-1:0] u_poly,

  // Check node input and output
  input  logic            [FRAME_W-1:0] cn_in_frame,
  output spb_engine_cfg_t               cn_in_cfg,
  input  logic            [FRAME_W-1:0] cn_out_frame,
  output logic                          v_gf256,
  output logic            [ POLY_W-1:0] v_poly,

  // C2V to the message memory and the decision
  input  logic               v_valid,
  output logic               v_ready,
  input  logic [FRAME_W-1:0] v_frame,
  output logic               c2v_valid,
  input  logic               c2v_ready,

  // Decision, its queue and the row check
  input  logic                          dq_valid,
  output logic                          dq_pop,
  output logic                          d_in_valid,
  input  logic                          d_in_ready,
  output spb_engine_cfg_t               d_in_cfg,
  input  logic                          d_valid,
  output logic                          d_ready,
  input  logic            [FRAME_W-1:0] d_frame,
  output logic            [        1:0] d_fork_valid,
  input  logic            [        1:0] d_fork_ready,
  output logic                          d_gf256,
  output logic            [ POLY_W-1:0] d_poly
);

  // ---------------------------------------------------------------------------
  // U to the multiply and the decision queue
  // ---------------------------------------------------------------------------
  spb_core_fork #(
    .N(2)
  ) u_u_fork (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (u_valid),
    .in_ready (u_ready),
    .out_valid(u_fork_valid),
    .out_ready(u_fork_ready)
  );

  assign u_gf256 = frame_cfg[u_frame].gf256;
  assign u_poly  = frame_poly[u_frame];

  // ---------------------------------------------------------------------------
  // Check node settings and the divide
  // ---------------------------------------------------------------------------
  assign cn_in_cfg = frame_cfg[cn_in_frame];
  assign v_gf256   = frame_cfg[cn_out_frame].gf256;
  assign v_poly    = frame_poly[cn_out_frame];

  // ---------------------------------------------------------------------------
  // C2V to the message memory and, with U, to the decision
  // ---------------------------------------------------------------------------
  logic [1:0] v_fork_valid;
  logic [1:0] v_fork_ready;

  spb_core_fork #(
    .N(2)
  ) u_v_fork (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (v_valid),
    .in_ready (v_ready),
    .out_valid(v_fork_valid),
    .out_ready(v_fork_ready)
  );

  assign c2v_valid       = v_fork_valid[0];
  assign v_fork_ready[0] = c2v_ready;

  assign d_in_valid      = v_fork_valid[1] && dq_valid;
  assign v_fork_ready[1] = d_in_ready && dq_valid;
  assign dq_pop          = d_in_valid && d_in_ready;
  assign d_in_cfg        = frame_cfg[v_frame];

  // ---------------------------------------------------------------------------
  // Decision to the retire side and to the row check
  // ---------------------------------------------------------------------------
  spb_core_fork #(
    .N(2)
  ) u_d_fork (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (d_valid),
    .in_ready (d_ready),
    .out_valid(d_fork_valid),
    .out_ready(d_fork_ready)
  );

  assign d_gf256 = frame_cfg[d_frame].gf256;
  assign d_poly  = frame_poly[d_frame];

endmodule
