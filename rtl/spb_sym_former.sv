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

  localparam int LANE_W = $clog2(FORMER_LANES);
  localparam int OUT_DEPTH = 2;

  localparam logic [SYM_W-1:0] SYM_LAST_GF64 = SYM_W'((1 << GF64_DEGREE) - 1);
  localparam logic [SYM_W-1:0] SYM_LAST_GF256 = SYM_W'((1 << GF256_DEGREE) - 1);
  localparam int DONE_W = $clog2(NUM_FRAMES + 1);
  localparam int DONE_AW = $clog2(NUM_FRAMES);

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------
  logic               front_frame_ready;
  logic               tables_build_ready;
  logic               frame_fire;
  logic               active_q;
  logic [FRAME_W-1:0] active_frame_q;
  logic [COL_W-1:0]   active_n_q;
  logic               input_busy;
  logic               input_abort;
  logic               active_end;
  logic [DONE_W-1:0]  done_count_q;
  logic               inv_done_q;

  assign frame_ready = !active_q && front_frame_ready && tables_build_ready
                    && done_count_q < DONE_W'(unsigned'(NUM_FRAMES));
  assign frame_fire  = frame_valid && frame_ready;
  assign active_end  = active_q && !input_busy && inv_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      active_frame_q <= '0;
      active_n_q     <= '0;
    end else if (frame_fire) begin
      active_q       <= 1'b1;
      active_frame_q <= frame_id;
      active_n_q     <= frame_n;
    end else if (active_end) begin
      active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // GF tables and inverse pairs
  // ---------------------------------------------------------------------------
  // After the build the pairs are looked up in order, a = 1 to q - 1.
  logic             tables_valid;
  logic             tables_gf256;
  logic             tables_primitive;
  logic             lookup_valid;
  logic             lookup_ready;
  logic             inv_pending_q;
  logic [SYM_W-1:0] inv_next_q;
  logic [SYM_W-1:0] inv_top;

  assign inv_top      = tables_gf256 ? SYM_LAST_GF256 : SYM_LAST_GF64;
  assign lookup_valid = inv_pending_q && tables_valid;
  assign inv_frame    = active_frame_q;
  assign inv_last     = inv_sym == inv_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_pending_q <= 1'b0;
      inv_next_q    <= '0;
      inv_done_q    <= 1'b0;
    end else if (frame_fire) begin
      inv_pending_q <= 1'b1;
      inv_next_q    <= SYM_W'(1'b1);
      inv_done_q    <= 1'b0;
    end else begin
      if (lookup_valid && lookup_ready) begin
        inv_next_q <= inv_next_q + SYM_W'(1'b1);
        if (inv_next_q == inv_top) begin
          inv_pending_q <= 1'b0;
        end
      end
      if (inv_valid && inv_ready && inv_last) begin
        inv_done_q <= 1'b1;
      end
    end
  end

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
  logic            sym_valid;
  logic            sym_ready;
  spb_former_sym_t sym;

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
  logic            [FORMER_LANES-1:0] lane_load_ready;
  logic            [FORMER_LANES-1:0] lane_load_valid;
  logic            [FORMER_LANES-1:0] lane_msg_valid;
  logic            [FORMER_LANES-1:0] lane_msg_grant;
  spb_former_out_t [FORMER_LANES-1:0] lane_msg_data;

  // Lowest free lane
  always_comb begin
    lane_load_valid = '0;
    for (int l = FORMER_LANES - 1; l >= 0; l--) begin
      if (lane_load_ready[l]) begin
        lane_load_valid    = '0;
        lane_load_valid[l] = sym_valid;
      end
    end
  end

  assign sym_ready = |lane_load_ready;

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

  // ---------------------------------------------------------------------------
  // Message arbiter and output queue
  // ---------------------------------------------------------------------------
  logic                                  out_room;
  logic [LANE_W-1:0]                     rr_q;
  logic [LANE_W-1:0]                     grant_lane;
  logic                                  grant_any;
  spb_former_out_t [OUT_DEPTH-1:0]       out_q;
  logic                                  out_write_q;
  logic                                  out_read_q;
  logic [1:0]                            out_count_q;
  logic                                  msg_fire;

  assign out_room = out_count_q < 2'(unsigned'(OUT_DEPTH));

  // Round robin from the lane after the last grant
  always_comb begin
    grant_lane = '0;
    grant_any  = 1'b0;
    for (int step = FORMER_LANES - 1; step >= 0; step--) begin
      logic [LANE_W-1:0] lane;
      lane = rr_q + LANE_W'(unsigned'(step));
      if (lane_msg_valid[lane]) begin
        grant_lane = lane;
        grant_any  = 1'b1;
      end
    end
  end

  always_comb begin
    lane_msg_grant = '0;
    lane_msg_grant[grant_lane] = grant_any && out_room;
  end

  assign msg_fire  = msg_valid && msg_ready;
  assign msg_valid = out_count_q != '0;
  assign msg_frame = out_q[out_read_q].frame;
  assign msg_col   = out_q[out_read_q].col;
  assign msg_data  = out_q[out_read_q].msg;
  assign msg_best  = out_q[out_read_q].best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q        <= '0;
      out_write_q <= 1'b0;
      out_read_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (grant_any && out_room) begin
        rr_q        <= grant_lane + LANE_W'(1'b1);
        out_write_q <= !out_write_q;
      end
      if (msg_fire) begin
        out_read_q <= !out_read_q;
      end
      out_count_q <= out_count_q + 2'(grant_any && out_room) - 2'(msg_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any && out_room) begin
      out_q[out_write_q] <= lane_msg_data[grant_lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Done reports
  // ---------------------------------------------------------------------------
  // Frames whose input and tables are finished wait here in order until all
  // their messages are accepted. Message counts are kept per frame id.
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [COL_W-1:0]   n;
    logic               aborted;
    logic               bad_poly;
  } done_entry_t;

  done_entry_t [NUM_FRAMES-1:0]            done_q;
  logic        [DONE_AW-1:0]               done_write_q;
  logic        [DONE_AW-1:0]               done_read_q;
  logic        [NUM_FRAMES-1:0][COL_W-1:0] sent_q;
  done_entry_t                             done_head;
  logic                                    done_head_ready;
  logic                                    done_pop;

  assign done_head       = done_q[done_read_q];
  assign done_head_ready = done_count_q != '0 && sent_q[done_head.frame] == done_head.n;
  assign done_pop        = done_head_ready && !done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_write_q <= '0;
      done_read_q  <= '0;
      done_count_q <= '0;
      sent_q       <= '0;
      done_valid   <= 1'b0;
    end else begin
      if (active_end) begin
        done_write_q <= done_write_q + DONE_AW'(1'b1);
      end
      if (done_pop) begin
        done_read_q <= done_read_q + DONE_AW'(1'b1);
      end
      done_count_q <= done_count_q + DONE_W'(active_end) - DONE_W'(done_pop);

      if (frame_fire) begin
        sent_q[frame_id] <= '0;
      end
      if (msg_fire) begin
        sent_q[msg_frame] <= sent_q[msg_frame] + COL_W'(1'b1);
      end

      if (done_pop) begin
        done_valid <= 1'b1;
      end else if (done_ready) begin
        done_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active_end) begin
      done_q[done_write_q].frame    <= active_frame_q;
      done_q[done_write_q].n        <= active_n_q;
      done_q[done_write_q].aborted  <= input_abort;
      done_q[done_write_q].bad_poly <= !tables_primitive;
    end
    if (done_pop) begin
      done_frame    <= done_head.frame;
      done_abort    <= done_head.aborted;
      done_bad_poly <= done_head.bad_poly;
    end
  end

endmodule
