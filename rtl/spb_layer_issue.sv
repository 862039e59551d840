// =============================================================================
// spb_layer_issue.sv : hazard check and lane dispatch of one slot
// =============================================================================

module spb_layer_issue
  import spb_pkg::*;
  import spb_core_pkg::*;
#(
  parameter int LANE_DEPTH = 8
) (
  input logic clk,
  input logic rst_n,

  // Frame control
  input  logic                          start,
  input  logic                          renew,
  input  logic            [FRAME_W-1:0] start_frame,
  input  spb_frame_info_t               start_info,
  input  logic                          stop,
  output logic                          busy,
  output logic            [SEQ_G_W-1:0] next_seq,

  // Hazard state from the retire side
  input logic [   SEQ_G_W-1:0] completed,
  input logic [   SEQ_G_W-1:0] retired,
  input logic [HOLD_SLOTS-1:0] hold_written,

  // Release of a staged layer to the lanes
  output logic release_want,
  input  logic release_grant,
  output logic flowing,

  // Edges from the fetch
  input  logic            edge_valid,
  output logic            edge_ready,
  input  spb_fetch_edge_t edge_in,

  // Inverse table of the frame
  output logic             inv_req,
  output logic [SYM_W-1:0] inv_addr,
  input  logic [SYM_W-1:0] inv_rdata,

  // Dispatch record for the retire side
  output logic              disp_valid,
  output logic [HOLD_W-1:0] disp_hold,
  output logic [LANE_W-1:0] disp_lane,
  output logic [ POS_W-1:0] disp_pos,
  output logic              disp_first,
  output logic              disp_row_last,
  output logic              disp_layer_last,

  // Lane queues
  output logic           [NUM_LANES-1:0] lane_valid,
  input  logic           [NUM_LANES-1:0] lane_ready,
  output spb_lane_edge_t [NUM_LANES-1:0] lane_edge,

  // Layer release, for measurements and checks
  output logic               layer_start,
  output logic [SEQ_G_W-1:0] layer_seq
);

  localparam logic [SEQ_G_W-1:0] DEPTH_G = SEQ_G_W'(DEP_DEPTH);
  localparam logic [SEQ_G_W-1:0] HOLD_G = SEQ_G_W'(HOLD_SLOTS);
  localparam int DEP_W = $clog2(DEP_DEPTH + 1);
  localparam logic [DEP_W-1:0] DEP_ALL = DEP_W'(DEP_DEPTH);

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic [FRAME_W-1:0]   frame_q;
  spb_frame_info_t      info_q;
  logic [SEQ_G_W-1:0]   seq_q;
  logic                 mid_q;
  logic [HOLD_W-1:0]    hold_q;
  logic [SEQ_G_W-1:0]   release_seq_q;
  logic                 pend_q;
  logic [DEP_DEPTH-1:0] pend_mask_q;
  logic [DEP_W-1:0]     frame_issued_q;
  logic                 want_q;
  logic [HOLD_W-1:0]    pend_hold;

  assign pend_hold = release_seq_q[HOLD_W-1:0];

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  // The edges of the next layer are staged into the lane queues while earlier
  // layers run, and stay invisible to the lanes until the layer is released.
  // One layer at most waits staged, and its hold slot must already be free.
  logic first_edge;
  logic hold_free;
  logic may_stage;
  logic p0_take;
  logic p1_valid_q;
  logic p1_advance;

  assign first_edge = (edge_in.lane == '0) && (edge_in.pos == '0);
  assign hold_free  = (seq_q - retired) < HOLD_G;
  assign may_stage  = !stop && !pend_q && hold_free;
  assign edge_ready = (mid_q || (first_edge && may_stage)) && (!p1_valid_q || p1_advance);
  assign p0_take    = edge_valid && edge_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q  <= '0;
      mid_q  <= 1'b0;
      hold_q <= '0;
    end else if (start) begin
      seq_q  <= '0;
      mid_q  <= 1'b0;
      hold_q <= '0;
    end else if (p0_take) begin
      if (!mid_q) begin
        seq_q  <= seq_q + 1'b1;
        hold_q <= seq_q[HOLD_W-1:0];
      end
      mid_q <= !edge_in.layer_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  // At most DEP_DEPTH layers wait for results. Every layer up to
  // g - DEP_DEPTH has all its results in, so a dependence beyond the mask span
  // is always met. The decision is registered, which is safe because the
  // hazard state of older layers only moves forward while a layer waits.
  // A layer is released whole, or early when a full lane queue stops its
  // staging, so that a row longer than the queue cannot block it.
  // The sequence runs on across the frames of the slot. Mask bits that reach
  // back past the frame's first layer name another frame's layers and are
  // ignored, because frames share no messages.
  logic hazard_clear;
  logic staged_whole;
  logic staging_stuck;

  always_comb begin
    hazard_clear = (release_seq_q - completed) < DEPTH_G;
    for (int d = 1; d <= DEP_DEPTH; d++) begin
      if (pend_mask_q[d-1] && (DEP_W'(unsigned'(d)) <= frame_issued_q)
          && !hold_written[HOLD_W'(release_seq_q - SEQ_G_W'(unsigned'(d)))]) begin
        hazard_clear = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_seq_q  <= '0;
      pend_q         <= 1'b0;
      want_q         <= 1'b0;
      frame_issued_q <= '0;
    end else if (start) begin
      release_seq_q  <= '0;
      pend_q         <= 1'b0;
      want_q         <= 1'b0;
      frame_issued_q <= '0;
    end else if (renew) begin
      frame_issued_q <= '0;
    end else begin
      if (release_grant) begin
        release_seq_q <= release_seq_q + 1'b1;
        pend_q        <= 1'b0;
        if (frame_issued_q != DEP_ALL) begin
          frame_issued_q <= frame_issued_q + 1'b1;
        end
      end else if (p0_take && !mid_q) begin
        pend_q <= 1'b1;
      end
      want_q <= pend_q && hazard_clear && (staged_whole || staging_stuck) && !release_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_take && !mid_q) begin
      pend_mask_q <= edge_in.mask;
    end
  end

  assign release_want = want_q;
  assign layer_start  = release_grant;
  assign layer_seq    = release_seq_q;

  always_ff @(posedge clk) begin
    if (start || renew) begin
      frame_q <= start_frame;
      info_q  <= start_info;
    end
  end

  assign next_seq = seq_q;

  // ---------------------------------------------------------------------------
  // Addresses and inverse look-up
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ITER_W-1:0]    iter;
    logic [LAYER_W-1:0]   layer;
    logic [LANE_W-1:0]    lane;
    logic [POS_W-1:0]     pos;
    logic                 row_last;
    logic                 layer_last;
    logic [EDGE_W-1:0]    edge_id;
    logic [COL_W-1:0]     col;
    logic [SYM_W-1:0]     coef;
    logic [SIB_CNT_W-1:0] sib_count;
  } p1_edge_t;

  p1_edge_t                       p1_edge_q;
  logic                           p1_inv_fresh_q;
  logic [SYM_W-1:0]               p1_inv_q;
  logic [SYM_W-1:0]               p1_inv;
  logic [HOLD_W-1:0]              p1_hold_q;
  logic                           p1_first_q;
  logic [MSG_AW-1:0]              p1_chan_q;
  logic [SIB_MAX-1:0][MSG_AW-1:0] p1_sib_q;
  logic                           wide;

  assign wide     = info_q.cfg.wide;
  assign inv_req  = p0_take;
  assign inv_addr = edge_in.coef;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (start) begin
      p1_valid_q <= 1'b0;
    end else if (p0_take) begin
      p1_valid_q <= 1'b1;
    end else if (p1_advance) begin
      p1_valid_q <= 1'b0;
    end
  end

  // The inverse is taken from the table in the cycle after the look-up and
  // kept here while the stage waits, because the table output is not held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_inv_fresh_q <= 1'b0;
    end else begin
      p1_inv_fresh_q <= p0_take;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_inv_fresh_q) begin
      p1_inv_q <= inv_rdata;
    end
  end

  assign p1_inv = p1_inv_fresh_q ? inv_rdata : p1_inv_q;

  always_ff @(posedge clk) begin
    if (p0_take) begin
      p1_edge_q.iter       <= edge_in.iter;
      p1_edge_q.layer      <= edge_in.layer;
      p1_edge_q.lane       <= edge_in.lane;
      p1_edge_q.pos        <= edge_in.pos;
      p1_edge_q.row_last   <= edge_in.row_last;
      p1_edge_q.layer_last <= edge_in.layer_last;
      p1_edge_q.edge_id    <= edge_in.edge_id;
      p1_edge_q.col        <= edge_in.col;
      p1_edge_q.coef       <= edge_in.coef;
      p1_edge_q.sib_count  <= edge_in.sib_count;
      p1_hold_q  <= mid_q ? hold_q : seq_q[HOLD_W-1:0];
      p1_first_q <= !mid_q;
      p1_chan_q  <= msg_word_addr(info_q.chan_base, EDGE_W'(edge_in.col), wide, 1'b0);
      for (int k = 0; k < SIB_MAX; k++) begin
        p1_sib_q[k] <= msg_offset(edge_in.sib[k], wide, 1'b0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane queues
  // ---------------------------------------------------------------------------
  spb_lane_edge_t            p1_out;
  logic [NUM_LANES-1:0]      push_ready;

  always_comb begin
    p1_out                = '0;
    p1_out.tag.frame      = frame_q;
    p1_out.tag.layer      = p1_edge_q.layer[LAYER_IDX_W-1:0];
    p1_out.tag.iter       = p1_edge_q.iter;
    p1_out.tag.lane       = p1_edge_q.lane;
    p1_out.tag.pos        = p1_edge_q.pos;
    p1_out.tag.pos_last   = p1_edge_q.row_last;
    p1_out.tag.edge_id    = p1_edge_q.edge_id;
    p1_out.tag.col        = p1_edge_q.col;
    p1_out.tag.coef       = p1_edge_q.coef;
    p1_out.tag.coef_inv   = p1_inv;
    p1_out.cfg.gf256      = info_q.cfg.gf256;
    p1_out.cfg.nm         = info_q.cfg.nm;
    p1_out.cfg.budget     = info_q.cfg.budget;
    p1_out.cfg.offset     = info_q.cfg.offset;
    p1_out.wide           = wide;
    p1_out.sib_count      = p1_edge_q.sib_count;
    p1_out.chan_addr      = p1_chan_q;
    p1_out.sib_addr       = p1_sib_q;
  end

  assign p1_advance = p1_valid_q && push_ready[p1_edge_q.lane];

  // Queue entries carry their hold slot, so that the entries of the staged
  // layer can be held back at the queue heads
  typedef struct packed {
    logic [HOLD_W-1:0] hold;
    spb_lane_edge_t    edge_data;
  } queue_entry_t;

  queue_entry_t push_entry;

  assign push_entry.hold      = p1_hold_q;
  assign push_entry.edge_data = p1_out;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam logic [LANE_W-1:0] LANE = LANE_W'(l);

    logic         head_valid;
    queue_entry_t head;

    spb_core_ram_fifo #(
      .T    (queue_entry_t),
      .DEPTH(LANE_DEPTH)
    ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(p1_valid_q && p1_edge_q.lane == LANE),
      .push_ready(push_ready[l]),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (lane_ready[l]),
      .pop_data  (head)
    );

    assign lane_valid[l] = head_valid && !(pend_q && head.hold == pend_hold);
    assign lane_edge[l]  = head.edge_data;
  end

  assign disp_valid      = p1_advance;
  assign disp_hold       = p1_hold_q;
  assign disp_lane       = p1_edge_q.lane;
  assign disp_pos        = p1_edge_q.pos;
  assign disp_first      = p1_first_q;
  assign disp_row_last   = p1_edge_q.row_last;
  assign disp_layer_last = p1_edge_q.layer_last;

  assign staged_whole  = !mid_q && !(p1_valid_q && p1_hold_q == pend_hold);
  assign staging_stuck = p1_valid_q && !push_ready[p1_edge_q.lane];

  // A released layer still has edges on their way to the lane queues
  assign flowing = (mid_q && !pend_q) || (p1_valid_q && !(pend_q && p1_hold_q == pend_hold));
  assign busy    = mid_q || p1_valid_q || pend_q;

endmodule
