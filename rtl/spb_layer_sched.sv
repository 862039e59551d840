// =============================================================================
// spb_layer_sched.sv : layer scheduler of the decoder core
// =============================================================================

module spb_layer_sched
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Jobs in acceptance order
  input  logic              job_valid,
  output logic              job_ready,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_der,

  // Software abort
  input logic             abort_valid,
  input logic [SEQ_W-1:0] abort_seq,

  // LLR stream seen at the former input
  input logic       llr_fire,
  input logic       llr_end,
  input logic       llr_abort,
  input spb_cause_e llr_cause,

  // Former start
  output logic               former_valid,
  input  logic               former_ready,
  output logic [FRAME_W-1:0] former_frame,
  output logic               former_gf256,
  output logic [ POLY_W-1:0] former_poly,
  output logic [   NM_W-1:0] former_nm,
  output logic [ COST_W-1:0] former_offset,
  output logic [  COL_W-1:0] former_n,

  // Former inverse table
  input  logic               inv_valid,
  output logic               inv_ready,
  input  logic [FRAME_W-1:0] inv_frame,
  input  logic [  SYM_W-1:0] inv_sym,
  input  logic [  SYM_W-1:0] inv_value,

  // Former channel messages
  input  logic                   chan_valid,
  output logic                   chan_ready,
  input  logic     [FRAME_W-1:0] chan_frame,
  input  logic     [  COL_W-1:0] chan_col,
  input  spb_msg_t               chan_msg,
  input  logic     [  SYM_W-1:0] chan_best,

  // Former done
  input  logic               fdone_valid,
  output logic               fdone_ready,
  input  logic [FRAME_W-1:0] fdone_frame,
  input  logic               fdone_abort,
  input  logic               fdone_bad_poly,

  // Edge-table read ports, one per decoding slot
  output logic           [NUM_DEC_SLOTS-1:0]              et_req_valid,
  input  logic           [NUM_DEC_SLOTS-1:0]              et_req_ready,
  output logic           [NUM_DEC_SLOTS-1:0][ COPY_W-1:0] et_req_copy,
  output logic           [NUM_DEC_SLOTS-1:0][ETAB_AW-1:0] et_req_addr,
  input  logic           [NUM_DEC_SLOTS-1:0]              et_rsp_valid,
  input  spb_etab_word_t [NUM_DEC_SLOTS-1:0]              et_rsp_data,

  // Copy release
  output logic              rel_valid,
  output logic [COPY_W-1:0] rel_copy,

  // Message memory: lane reads, lane C2V writes and the former's writes
  output logic          [NUM_LANES-1:0]                mem_rd_valid,
  input  logic          [NUM_LANES-1:0]                mem_rd_ready,
  output logic          [NUM_LANES-1:0][ MSG_VA_W-1:0] mem_rd_addr,
  input  logic          [NUM_LANES-1:0]                mem_rsp_valid,
  output logic          [NUM_LANES-1:0]                mem_rsp_ready,
  input  spb_msg_word_t [NUM_LANES-1:0]                mem_rsp_data,
  output logic          [  NUM_LANES:0]                mem_wr_valid,
  input  logic          [  NUM_LANES:0]                mem_wr_ready,
  output logic          [  NUM_LANES:0][ MSG_VA_W-1:0] mem_wr_addr,
  output spb_msg_word_t [  NUM_LANES:0]                mem_wr_data,
  output logic          [  NUM_LANES:0][WR_USER_W-1:0] mem_wr_user,
  input  logic          [  NUM_LANES:0]                mem_wr_done,
  input  logic          [  NUM_LANES:0][WR_USER_W-1:0] mem_wr_done_user,

  // Page table writes of the message memory
  output logic                  map_valid,
  output logic [   FRAME_W-1:0] map_frame,
  output logic [MSG_PAGE_W-1:0] map_index,
  output logic [MSG_PAGE_W-1:0] map_page,

  // Frames that the lanes address in the message memory
  output logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] mem_slot_frame,
  output logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] mem_sealed_frame,

  // VN unit inputs
  output logic            [NUM_LANES-1:0]                vn_valid,
  input  logic            [NUM_LANES-1:0]                vn_ready,
  output spb_msg_t        [NUM_LANES-1:0]                vn_channel,
  output spb_msg_t        [NUM_LANES-1:0][  SIB_MAX-1:0] vn_sibling,
  output logic            [NUM_LANES-1:0][SIB_CNT_W-1:0] vn_count,
  output spb_engine_cfg_t [NUM_LANES-1:0]                vn_cfg,
  output spb_edge_tag_t   [NUM_LANES-1:0]                vn_tag,

  // New C2V messages in the column domain
  input  logic          [NUM_LANES-1:0] c2v_valid,
  output logic          [NUM_LANES-1:0] c2v_ready,
  input  spb_msg_t      [NUM_LANES-1:0] c2v_msg,
  input  spb_edge_tag_t [NUM_LANES-1:0] c2v_tag,

  // Decisions
  input  logic          [NUM_LANES-1:0]            dec_valid,
  output logic          [NUM_LANES-1:0]            dec_ready,
  input  logic          [NUM_LANES-1:0][SYM_W-1:0] dec_sym,
  input  spb_edge_tag_t [NUM_LANES-1:0]            dec_tag,

  // Row results
  input  logic [NUM_LANES-1:0]              row_valid,
  output logic [NUM_LANES-1:0]              row_ready,
  input  logic [NUM_LANES-1:0]              row_satisfied,
  input  logic [NUM_LANES-1:0][FRAME_W-1:0] row_frame,
  input  logic [NUM_LANES-1:0][LAYER_W-1:0] row_layer,
  input  logic [NUM_LANES-1:0][ ITER_W-1:0] row_iter,

  // Frame configuration by frame identifier
  output spb_frame_info_t [NUM_FRAMES-1:0] frame_info,

  // Result record and information bits
  output logic                        res_valid,
  input  logic                        res_ready,
  output spb_job_t                    res_job,
  output spb_status_e                 res_status,
  output logic        [   ITER_W-1:0] res_iters,
  output spb_cause_e                  res_cause,
  output logic        [LLR_CNT_W-1:0] res_info_bits,
  output logic                        bits_valid,
  input  logic                        bits_ready,
  output logic        [  AXIS_DW-1:0] bits_data,
  output logic                        bits_last
);

  localparam int FORMER_PORT = NUM_LANES;

  // ---------------------------------------------------------------------------
  // Frame table
  // ---------------------------------------------------------------------------
  spb_frame_info_t   [NUM_FRAMES-1:0]                stage_info_all;
  spb_frame_info_t                                   stage_info;
  logic              [NUM_DEC_SLOTS-1:0]             slot_start;
  logic              [NUM_DEC_SLOTS-1:0]             slot_busy;
  logic              [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame;
  logic              [NUM_DEC_SLOTS-1:0]             slot_abort;
  logic              [NUM_DEC_SLOTS-1:0]             slot_mapped;
  logic              [NUM_DEC_SLOTS-1:0]             slot_open;
  logic              [NUM_DEC_SLOTS-1:0]             slot_old_busy;
  logic              [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame;
  logic              [NUM_DEC_SLOTS-1:0]             slot_done;
  logic              [NUM_DEC_SLOTS-1:0]             slot_done_old;
  spb_status_e       [NUM_DEC_SLOTS-1:0]             slot_status;
  logic              [NUM_DEC_SLOTS-1:0][ITER_W-1:0] slot_iters;
  logic              [NUM_FRAMES-1:0]                former_idle;

  logic                                              head_valid;
  logic                                              head_ready;
  spb_job_t                                          head_job;
  logic                                              head_has_frame;
  logic              [FRAME_W-1:0]                   head_frame;
  spb_status_e                                       head_status;
  logic              [ITER_W-1:0]                    head_iters;
  spb_cause_e                                        head_cause;
  logic                                              head_free;

  // The done frame is read only under fdone_valid, so that fdone_ready is
  // known while no report is offered.
  spb_frame_table u_frames (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job              (job),
    .job_hdr          (job_hdr),
    .job_der          (job_der),
    .abort_valid      (abort_valid),
    .abort_seq        (abort_seq),
    .stage_valid      (former_valid),
    .stage_ready      (former_ready),
    .stage_frame      (former_frame),
    .stage_info       (stage_info),
    .llr_fire         (llr_fire),
    .llr_end          (llr_end),
    .llr_abort        (llr_abort),
    .llr_cause        (llr_cause),
    .done_valid       (fdone_valid),
    .done_ready       (fdone_ready),
    .done_frame       (fdone_frame),
    .done_abort       (fdone_abort),
    .done_bad_poly    (fdone_bad_poly),
    .stage_writes_idle(!fdone_valid || former_idle[fdone_frame]),
    .slot_start       (slot_start),
    .slot_busy        (slot_busy),
    .slot_frame       (slot_frame),
    .slot_abort       (slot_abort),
    .slot_mapped      (slot_mapped),
    .slot_open        (slot_open),
    .slot_old_busy    (slot_old_busy),
    .slot_old_frame   (slot_old_frame),
    .slot_done        (slot_done),
    .slot_done_old    (slot_done_old),
    .slot_status      (slot_status),
    .slot_iters       (slot_iters),
    .frame_info       (stage_info_all),
    .map_valid        (map_valid),
    .map_frame        (map_frame),
    .map_index        (map_index),
    .map_page         (map_page),
    .rel_valid        (rel_valid),
    .rel_copy         (rel_copy),
    .out_valid        (head_valid),
    .out_ready        (head_ready),
    .out_job          (head_job),
    .out_has_frame    (head_has_frame),
    .out_frame        (head_frame),
    .out_status       (head_status),
    .out_iters        (head_iters),
    .out_cause        (head_cause),
    .out_free         (head_free)
  );

  assign frame_info    = stage_info_all;
  assign former_gf256  = stage_info.cfg.gf256;
  assign former_poly   = stage_info.cfg.poly;
  assign former_nm     = stage_info.cfg.nm;
  assign former_offset = stage_info.cfg.offset;
  assign former_n      = stage_info.n;

  // ---------------------------------------------------------------------------
  // Former writes and inverse tables
  // ---------------------------------------------------------------------------
  logic [NUM_DEC_SLOTS-1:0]            inv_rd_req;
  logic [NUM_DEC_SLOTS-1:0][SYM_W-1:0] inv_rd_addr;
  logic [NUM_DEC_SLOTS-1:0][SYM_W-1:0] inv_rd_data;

  spb_former_write u_former_write (
    .clk             (clk),
    .rst_n           (rst_n),
    .frame_info      (stage_info_all),
    .chan_valid      (chan_valid),
    .chan_ready      (chan_ready),
    .chan_frame      (chan_frame),
    .chan_col        (chan_col),
    .chan_msg        (chan_msg),
    .mem_wr_valid    (mem_wr_valid[FORMER_PORT]),
    .mem_wr_ready    (mem_wr_ready[FORMER_PORT]),
    .mem_wr_addr     (mem_wr_addr[FORMER_PORT]),
    .mem_wr_data     (mem_wr_data[FORMER_PORT]),
    .mem_wr_user     (mem_wr_user[FORMER_PORT]),
    .mem_wr_done     (mem_wr_done[FORMER_PORT]),
    .mem_wr_done_user(mem_wr_done_user[FORMER_PORT]),
    .former_idle     (former_idle),
    .inv_valid       (inv_valid),
    .inv_ready       (inv_ready),
    .inv_frame       (inv_frame),
    .inv_sym         (inv_sym),
    .inv_value       (inv_value),
    .slot_frame      (slot_frame),
    .inv_rd_req      (inv_rd_req),
    .inv_rd_addr     (inv_rd_addr),
    .inv_rd_data     (inv_rd_data)
  );

  // ---------------------------------------------------------------------------
  // C2V writes and result routing
  // ---------------------------------------------------------------------------
  logic      [NUM_DEC_SLOTS-1:0]             slot_renew;
  logic      [NUM_DEC_SLOTS-1:0][SEQ_G_W-1:0] slot_next_seq;

  logic      [NUM_LANES-1:0]                 obs_c2v_found;
  logic      [NUM_LANES-1:0]                 dec_found;
  logic      [NUM_LANES-1:0][SLOT_IDX_W-1:0] dec_slot;
  logic      [NUM_LANES-1:0][HOLD_W-1:0]     dec_hold;
  logic      [NUM_LANES-1:0][POS_W-1:0]      dec_pos;
  spb_hold_t [NUM_LANES-1:0]                 dec_data;
  logic      [NUM_LANES-1:0]                 row_found;
  logic      [NUM_LANES-1:0][SLOT_IDX_W-1:0] row_slot;
  logic      [NUM_LANES-1:0][HOLD_W-1:0]     row_hold;
  logic      [NUM_LANES-1:0][SLOT_IDX_W-1:0] wr_slot;
  logic      [NUM_LANES-1:0][HOLD_W-1:0]     wr_hold;
  logic      [NUM_LANES-1:0]                 wr_last;

  assign dec_ready = '1;
  assign row_ready = '1;

  spb_c2v_write u_c2v (
    .clk             (clk),
    .rst_n           (rst_n),
    .frame_info      (stage_info_all),
    .slot_start      (slot_start),
    .slot_renew      (slot_renew),
    .slot_next_seq   (slot_next_seq),
    .slot_busy       (slot_busy),
    .slot_frame      (slot_frame),
    .slot_old_busy   (slot_old_busy),
    .slot_old_frame  (slot_old_frame),
    .c2v_valid       (c2v_valid),
    .c2v_ready       (c2v_ready),
    .c2v_msg         (c2v_msg),
    .c2v_tag         (c2v_tag),
    .c2v_found       (obs_c2v_found),
    .mem_wr_valid    (mem_wr_valid[NUM_LANES-1:0]),
    .mem_wr_ready    (mem_wr_ready[NUM_LANES-1:0]),
    .mem_wr_addr     (mem_wr_addr[NUM_LANES-1:0]),
    .mem_wr_data     (mem_wr_data[NUM_LANES-1:0]),
    .mem_wr_user     (mem_wr_user[NUM_LANES-1:0]),
    .mem_wr_done_user(mem_wr_done_user[NUM_LANES-1:0]),
    .dec_sym         (dec_sym),
    .dec_tag         (dec_tag),
    .dec_found       (dec_found),
    .dec_slot        (dec_slot),
    .dec_hold        (dec_hold),
    .dec_pos         (dec_pos),
    .dec_data        (dec_data),
    .row_frame       (row_frame),
    .row_layer       (row_layer),
    .row_iter        (row_iter),
    .row_found       (row_found),
    .row_slot        (row_slot),
    .row_hold        (row_hold),
    .wr_slot         (wr_slot),
    .wr_hold         (wr_hold),
    .wr_last         (wr_last)
  );

  // ---------------------------------------------------------------------------
  // Decision hold memories
  // ---------------------------------------------------------------------------
  logic      [NUM_DEC_SLOTS-1:0]              hold_rd_valid;
  logic      [NUM_DEC_SLOTS-1:0]              hold_rd_ready;
  logic      [NUM_DEC_SLOTS-1:0][LANE_W-1:0]  hold_rd_lane;
  logic      [NUM_DEC_SLOTS-1:0][HOLD_AW-1:0] hold_rd_addr;
  spb_hold_t [NUM_LANES-1:0]                  hold_rd_data;

  spb_dec_hold u_hold (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(dec_valid & dec_found),
    .wr_slot (dec_slot),
    .wr_hold (dec_hold),
    .wr_pos  (dec_pos),
    .wr_data (dec_data),
    .rd_valid(hold_rd_valid),
    .rd_ready(hold_rd_ready),
    .rd_lane (hold_rd_lane),
    .rd_addr (hold_rd_addr),
    .rd_data (hold_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Decoding slots
  // ---------------------------------------------------------------------------
  spb_lane_edge_t [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0] lane_edge;
  logic           [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0] lane_valid;
  logic           [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0] lane_ready;

  logic           [NUM_DEC_SLOTS-1:0]              db_rd_req;
  logic           [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] db_rd_addr;
  spb_dbuf_word_t [NUM_DEC_SLOTS-1:0]              db_rd_data;
  logic           [NUM_DEC_SLOTS-1:0]              db_wr_req;
  logic           [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] db_wr_addr;
  spb_dbuf_word_t [NUM_DEC_SLOTS-1:0]              db_wr_data;

  logic [NUM_DEC_SLOTS-1:0] release_want;
  logic [NUM_DEC_SLOTS-1:0] issue_want;
  logic [NUM_DEC_SLOTS-1:0] release_grant;
  logic [NUM_DEC_SLOTS-1:0] slot_flowing;
  logic [NUM_DEC_SLOTS-1:0] slot_lane_valid;

  // Observation points for the bound checker and the testbench
  logic [NUM_DEC_SLOTS-1:0]              obs_layer_start;
  logic [NUM_DEC_SLOTS-1:0][SEQ_G_W-1:0] obs_layer_seq;
  logic [NUM_DEC_SLOTS-1:0]              obs_retire_valid;
  logic [NUM_DEC_SLOTS-1:0][SEQ_G_W-1:0] obs_retire_seq;
  logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0]             obs_take_valid;
  logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0][EDGE_W-1:0] obs_take_edge;
  logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0][FRAME_W-1:0] obs_take_frame;
  logic [NUM_DEC_SLOTS-1:0][HOLD_SLOTS-1:0] obs_hold_written;
  logic [NUM_DEC_SLOTS-1:0]              obs_renew;

  logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] retire_frame;
  logic [NUM_DEC_SLOTS-1:0][   NM_W-1:0] slot_nm;

  assign mem_slot_frame   = slot_frame;
  assign mem_sealed_frame = slot_old_frame;

  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_slot
    localparam logic [SLOT_IDX_W-1:0] SLOT = SLOT_IDX_W'(s);

    spb_frame_info_t  info;
    logic             start_new;
    logic             fetch_flush;
    logic             fetch_idle;
    logic             fetch_drained;
    logic             seal;
    logic             renew;
    logic             old_done;
    logic             draining;
    logic             edge_valid;
    logic             edge_ready;
    spb_fetch_edge_t  edge_data;
    logic             issue_busy;
    logic             stop;
    logic [SEQ_G_W-1:0] completed;
    logic [SEQ_G_W-1:0] retired;
    logic [HOLD_SLOTS-1:0] hold_written;
    logic             disp_valid;
    logic [HOLD_W-1:0] disp_hold;
    logic [LANE_W-1:0] disp_lane;
    logic [POS_W-1:0] disp_pos;
    logic             disp_first;
    logic             disp_row_last;
    logic             disp_layer_last;
    logic [NUM_LANES-1:0] dec_mine;
    logic [NUM_LANES-1:0] row_mine;
    logic [NUM_LANES-1:0] wr_mine;

    spb_slot_control u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_index     (SLOT),
      .frame_info     (stage_info_all),
      .slot_frame     (slot_frame[s]),
      .info           (info),
      .slot_nm        (slot_nm[s]),
      .slot_start     (slot_start[s]),
      .start_new      (start_new),
      .renew          (renew),
      .seal           (seal),
      .slot_open      (slot_open[s]),
      .slot_done      (slot_done[s]),
      .slot_done_old  (slot_done_old[s]),
      .fetch_flush    (fetch_flush),
      .fetch_idle     (fetch_idle),
      .fetch_drained  (fetch_drained),
      .issue_busy     (issue_busy),
      .stop           (stop),
      .old_done       (old_done),
      .draining       (draining),
      .issue_want     (issue_want[s]),
      .slot_mapped    (slot_mapped[s]),
      .release_want   (release_want[s]),
      .slot_old_busy  (slot_old_busy[s]),
      .slot_old_frame (slot_old_frame[s]),
      .retire_frame   (retire_frame[s]),
      .lane_valid     (lane_valid[s]),
      .slot_lane_valid(slot_lane_valid[s]),
      .dec_valid      (dec_valid),
      .dec_found      (dec_found),
      .dec_slot       (dec_slot),
      .dec_mine       (dec_mine),
      .row_valid      (row_valid),
      .row_found      (row_found),
      .row_slot       (row_slot),
      .row_mine       (row_mine),
      .wr_done        (mem_wr_done[NUM_LANES-1:0]),
      .wr_last        (wr_last),
      .wr_slot        (wr_slot),
      .wr_mine        (wr_mine)
    );

    assign slot_renew[s] = renew;

    spb_edge_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (slot_start[s]),
      .start_info  (info),
      .flush       (fetch_flush),
      .idle        (fetch_idle),
      .drained     (fetch_drained),
      .et_req_valid(et_req_valid[s]),
      .et_req_ready(et_req_ready[s]),
      .et_req_copy (et_req_copy[s]),
      .et_req_addr (et_req_addr[s]),
      .et_rsp_valid(et_rsp_valid[s]),
      .et_rsp_data (et_rsp_data[s]),
      .out_valid   (edge_valid),
      .out_ready   (edge_ready),
      .out_edge    (edge_data)
    );

    spb_layer_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_new),
      .renew          (renew),
      .start_frame    (slot_frame[s]),
      .start_info     (info),
      .stop           (stop),
      .busy           (issue_busy),
      .next_seq       (slot_next_seq[s]),
      .completed      (completed),
      .retired        (retired),
      .hold_written   (hold_written),
      .release_want   (issue_want[s]),
      .release_grant  (release_grant[s]),
      .flowing        (slot_flowing[s]),
      .edge_valid     (edge_valid),
      .edge_ready     (edge_ready),
      .edge_in        (edge_data),
      .inv_req        (inv_rd_req[s]),
      .inv_addr       (inv_rd_addr[s]),
      .inv_rdata      (inv_rd_data[s]),
      .disp_valid     (disp_valid),
      .disp_hold      (disp_hold),
      .disp_lane      (disp_lane),
      .disp_pos       (disp_pos),
      .disp_first     (disp_first),
      .disp_row_last  (disp_row_last),
      .disp_layer_last(disp_layer_last),
      .lane_valid     (lane_valid[s]),
      .lane_ready     (lane_ready[s]),
      .lane_edge      (lane_edge[s]),
      .layer_start    (obs_layer_start[s]),
      .layer_seq      (obs_layer_seq[s])
    );

    assign obs_hold_written[s] = hold_written;

    spb_layer_retire u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_new),
      .renew          (renew),
      .seal           (seal),
      .seal_seq       (slot_next_seq[s]),
      .start_info     (info),
      .frame_abort    (slot_abort[s]),
      .disp_valid     (disp_valid),
      .disp_hold      (disp_hold),
      .disp_lane      (disp_lane),
      .disp_pos       (disp_pos),
      .disp_first     (disp_first),
      .disp_row_last  (disp_row_last),
      .disp_layer_last(disp_layer_last),
      .dec_valid      (dec_mine),
      .dec_hold       (dec_hold),
      .row_valid      (row_mine),
      .row_hold       (row_hold),
      .row_satisfied  (row_satisfied),
      .wr_valid       (wr_mine),
      .wr_hold        (wr_hold),
      .hold_rd_valid  (hold_rd_valid[s]),
      .hold_rd_ready  (hold_rd_ready[s]),
      .hold_rd_lane   (hold_rd_lane[s]),
      .hold_rd_addr   (hold_rd_addr[s]),
      .hold_rd_data   (hold_rd_data),
      .db_rd_req      (db_rd_req[s]),
      .db_rd_addr     (db_rd_addr[s]),
      .db_rd_data     (db_rd_data[s]),
      .db_wr_req      (db_wr_req[s]),
      .db_wr_addr     (db_wr_addr[s]),
      .db_wr_data     (db_wr_data[s]),
      .completed      (completed),
      .retired        (retired),
      .hold_written   (hold_written),
      .stop           (stop),
      .old_done       (old_done),
      .draining       (draining),
      .done_status    (slot_status[s]),
      .done_iters     (slot_iters[s]),
      .retire_valid   (obs_retire_valid[s]),
      .retire_seq     (obs_retire_seq[s])
    );
  end

  assign obs_renew = slot_renew;



  // ---------------------------------------------------------------------------
  // Layer admission
  // ---------------------------------------------------------------------------
  spb_layer_admit u_admit (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_nm        (slot_nm),
    .release_want   (release_want),
    .slot_flowing   (slot_flowing),
    .slot_lane_valid(slot_lane_valid),
    .release_grant  (release_grant)
  );

  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        obs_take_valid[s][l] = lane_valid[s][l] && lane_ready[s][l];
        obs_take_edge[s][l]  = lane_edge[s][l].tag.edge_id;
        obs_take_frame[s][l] = lane_edge[s][l].tag.frame;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand gathers
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic           [NUM_DEC_SLOTS-1:0] src_valid;
    logic           [NUM_DEC_SLOTS-1:0] src_ready;
    spb_lane_edge_t [NUM_DEC_SLOTS-1:0] src_edge;

    for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_src
      assign src_valid[s]     = lane_valid[s][l];
      assign src_edge[s]      = lane_edge[s][l];
      assign lane_ready[s][l] = src_ready[s];
    end

    spb_operand_gather u_gather (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_valid   (src_valid),
      .src_ready   (src_ready),
      .src_edge    (src_edge),
      .rd_req_valid(mem_rd_valid[l]),
      .rd_req_ready(mem_rd_ready[l]),
      .rd_req_addr (mem_rd_addr[l]),
      .rd_rsp_valid(mem_rsp_valid[l]),
      .rd_rsp_ready(mem_rsp_ready[l]),
      .rd_rsp_data (mem_rsp_data[l]),
      .vn_valid    (vn_valid[l]),
      .vn_ready    (vn_ready[l]),
      .vn_channel  (vn_channel[l]),
      .vn_sibling  (vn_sibling[l]),
      .vn_count    (vn_count[l]),
      .vn_cfg      (vn_cfg[l]),
      .vn_tag      (vn_tag[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Decision buffers and output
  // ---------------------------------------------------------------------------
  logic                                  out_db_req;
  logic [FRAME_W-1:0]                    out_db_frame;
  logic [DBUF_AW-1:0]                    out_db_addr;
  spb_dbuf_word_t                        out_db_rdata;

  spb_dec_buf u_decisions (
    .clk         (clk),
    .rst_n       (rst_n),
    .former_we   (chan_valid && chan_ready),
    .former_frame(chan_frame),
    .former_col  (chan_col),
    .former_sym  (chan_best),
    .slot_frame  (retire_frame),
    .ret_rd_req  (db_rd_req),
    .ret_rd_addr (db_rd_addr),
    .ret_rd_data (db_rd_data),
    .ret_wr_req  (db_wr_req),
    .ret_wr_addr (db_wr_addr),
    .ret_wr_data (db_wr_data),
    .out_req     (out_db_req),
    .out_frame   (out_db_frame),
    .out_addr    (out_db_addr),
    .out_rdata   (out_db_rdata)
  );

  spb_output u_output (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_valid    (head_valid),
    .head_ready    (head_ready),
    .head_job      (head_job),
    .head_has_frame(head_has_frame),
    .head_frame    (head_frame),
    .head_status   (head_status),
    .head_iters    (head_iters),
    .head_cause    (head_cause),
    .head_free     (head_free),
    .frame_info    (stage_info_all),
    .db_req        (out_db_req),
    .db_frame      (out_db_frame),
    .db_addr       (out_db_addr),
    .db_rdata      (out_db_rdata),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_job       (res_job),
    .res_status    (res_status),
    .res_iters     (res_iters),
    .res_cause     (res_cause),
    .res_info_bits (res_info_bits),
    .bits_valid    (bits_valid),
    .bits_ready    (bits_ready),
    .bits_data     (bits_data),
    .bits_last     (bits_last)
  );

endmodule
