// =============================================================================
// spb_layer_issue.sv : hazard check and lane dispatch of one slot
// =============================================================================

module spb_layer_issue
  import spb_pkg::*;
  import spb_core_pkg::*;
#(
  parameter int LANE_DEPTH = 8
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // Frame control
  input  logic                            start,
  input  logic [FRAME_W-1:0]              start_frame,
  input  spb_frame_info_t                 start_info,
  input  logic                            stop,
  output logic                            busy,

  // Hazard state from the retire side
  input  logic [SEQ_G_W-1:0]              completed,
  input  logic [SEQ_G_W-1:0]              retired,
  input  logic [HOLD_SLOTS-1:0]           hold_written,

  // Edges from the fetch
  input  logic                            edge_valid,
  output logic                            edge_ready,
  input  spb_fetch_edge_t                 edge_in,

  // Inverse table of the frame
  output logic                            inv_req,
  output logic [SYM_W-1:0]                inv_addr,
  input  logic [SYM_W-1:0]                inv_rdata,

  // Dispatch record for the retire side
  output logic                            disp_valid,
  output logic [HOLD_W-1:0]               disp_hold,
  output logic [LANE_W-1:0]               disp_lane,
  output logic [POS_W-1:0]                disp_pos,
  output logic                            disp_first,
  output logic                            disp_row_last,
  output logic                            disp_layer_last,
  output logic [EDGE_W-1:0]               disp_edge,

  // Lane queues
  output logic           [NUM_LANES-1:0]  lane_valid,
  input  logic           [NUM_LANES-1:0]  lane_ready,
  output spb_lane_edge_t [NUM_LANES-1:0]  lane_edge,

  // Layer start, for measurements and checks
  output logic                            layer_start,
  output logic [SEQ_G_W-1:0]              layer_seq
);

  localparam logic [SEQ_G_W-1:0] DEPTH_G = SEQ_G_W'(DEP_DEPTH);
  localparam logic [SEQ_G_W-1:0] HOLD_G  = SEQ_G_W'(HOLD_SLOTS);

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic [FRAME_W-1:0] frame_q;
  spb_frame_info_t    info_q;
  logic [SEQ_G_W-1:0] seq_q;        // next layer to start
  logic               mid_q;        // a layer is being dispatched
  logic [HOLD_W-1:0]  hold_q;       // hold slot of the layer in dispatch

  // ---------------------------------------------------------------------------
  // Issue condition at the first edge of a layer
  // ---------------------------------------------------------------------------
  logic               first_edge;
  logic               hazard_clear;
  logic               may_start;
  logic               p0_take;
  logic               p1_valid_q;
  logic               p1_advance;

  assign first_edge = (edge_in.lane == '0) && (edge_in.pos == '0);

  // At most DEP_DEPTH layers wait for results, and a hold slot must be free.
  // Every layer up to g - DEP_DEPTH has all its results in, so a dependence
  // beyond the mask span is always met.
  always_comb begin
    hazard_clear = ((seq_q - completed) < DEPTH_G) && ((seq_q - retired) < HOLD_G);
    for (int d = 1; d <= DEP_DEPTH; d++) begin
      if (edge_in.mask[d-1] && !hold_written[HOLD_W'(seq_q - SEQ_G_W'(unsigned'(d)))]) begin
        hazard_clear = 1'b0;
      end
    end
  end

  assign may_start  = !stop && hazard_clear;
  assign edge_ready = (mid_q || (first_edge && may_start)) && (!p1_valid_q || p1_advance);
  assign p0_take    = edge_valid && edge_ready;

  assign layer_start = p0_take && !mid_q;
  assign layer_seq   = seq_q;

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

  always_ff @(posedge clk) begin
    if (start) begin
      frame_q <= start_frame;
      info_q  <= start_info;
    end
  end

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
      p1_chan_q  <= msg_addr(info_q.chan_base, EDGE_W'(edge_in.col), wide);
      for (int k = 0; k < SIB_MAX; k++) begin
        p1_sib_q[k] <= msg_addr(info_q.c2v_base, edge_in.sib[k], wide);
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
    p1_out.tag.layer      = p1_edge_q.layer;
    p1_out.tag.iter       = p1_edge_q.iter;
    p1_out.tag.lane       = p1_edge_q.lane;
    p1_out.tag.pos        = p1_edge_q.pos;
    p1_out.tag.pos_last   = p1_edge_q.row_last;
    p1_out.tag.edge_id    = p1_edge_q.edge_id;
    p1_out.tag.col        = p1_edge_q.col;
    p1_out.tag.coef       = p1_edge_q.coef;
    p1_out.tag.coef_inv   = inv_rdata;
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

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam logic [LANE_W-1:0] LANE = LANE_W'(l);

    spb_core_fifo #(
      .T     (spb_lane_edge_t),
      .DEPTH (LANE_DEPTH)
    ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (1'b0),
      .push_valid (p1_valid_q && p1_edge_q.lane == LANE),
      .push_ready (push_ready[l]),
      .push_data  (p1_out),
      .pop_valid  (lane_valid[l]),
      .pop_ready  (lane_ready[l]),
      .pop_data   (lane_edge[l])
    );
  end

  assign disp_valid      = p1_advance;
  assign disp_hold       = p1_hold_q;
  assign disp_lane       = p1_edge_q.lane;
  assign disp_pos        = p1_edge_q.pos;
  assign disp_first      = p1_first_q;
  assign disp_row_last   = p1_edge_q.row_last;
  assign disp_layer_last = p1_edge_q.layer_last;
  assign disp_edge       = p1_edge_q.edge_id;

  assign busy = mid_q || p1_valid_q;

endmodule
