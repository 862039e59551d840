// =============================================================================
// spb_former_collect.sv : former frame control, message queue and done reports
// =============================================================================

module spb_former_collect
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame start
  input  logic               frame_valid,
  output logic               frame_ready,
  output logic               frame_fire,
  input  logic [FRAME_W-1:0] frame_id,
  input  logic [  COL_W-1:0] frame_n,
  input  logic               front_frame_ready,
  input  logic               tables_build_ready,

  // Front end state
  input logic input_busy,
  input logic input_abort,

  // Inverse pairs
  input  logic               tables_valid,
  input  logic               tables_gf256,
  input  logic               tables_primitive,
  output logic               lookup_valid,
  input  logic               lookup_ready,
  output logic [  SYM_W-1:0] inv_next_q,
  input  logic               inv_valid,
  input  logic               inv_ready,
  input  logic [  SYM_W-1:0] inv_sym,
  output logic [FRAME_W-1:0] inv_frame,
  output logic               inv_last,

  // Lane loads
  input  logic                    sym_valid,
  output logic                    sym_ready,
  input  logic [FORMER_LANES-1:0] lane_load_ready,
  output logic [FORMER_LANES-1:0] lane_load_valid,

  // Lane messages
  input  logic            [FORMER_LANES-1:0] lane_msg_valid,
  output logic            [FORMER_LANES-1:0] lane_msg_grant,
  input  spb_former_out_t [FORMER_LANES-1:0] lane_msg_data,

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
  logic               active_q;
  logic [FRAME_W-1:0] active_frame_q;
  logic [COL_W-1:0]   active_n_q;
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
  // Inverse pairs
  // ---------------------------------------------------------------------------
  // After the build the pairs are looked up in order, a = 1 to q - 1.
  logic             inv_pending_q;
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

  // ---------------------------------------------------------------------------
  // Lowest free lane
  // ---------------------------------------------------------------------------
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
