// =============================================================================
// spb_dec_core.sv : decoder core, former to output
// =============================================================================

module spb_dec_core
  import spb_pkg::*;
  import spb_core_pkg::*;
#(
  parameter int DQ_DEPTH = 32
) (
  input logic clk,
  input logic rst_n,

  // Jobs in acceptance order
  input  logic              job_valid,
  output logic              job_ready,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_der,

  // Combined LLRs of the job at the head of staging
  input  logic                                      llr_valid,
  output logic                                      llr_ready,
  input  logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                      llr_last,
  input  logic                                      llr_abort,
  input  spb_cause_e                                llr_cause,

  // Edge-table read ports, one per decoding slot
  output logic           [NUM_DEC_SLOTS-1:0]              et_req_valid,
  input  logic           [NUM_DEC_SLOTS-1:0]              et_req_ready,
  output logic           [NUM_DEC_SLOTS-1:0][ COPY_W-1:0] et_req_copy,
  output logic           [NUM_DEC_SLOTS-1:0][ETAB_AW-1:0] et_req_addr,
  input  logic           [NUM_DEC_SLOTS-1:0]              et_rsp_valid,
  input  spb_etab_word_t [NUM_DEC_SLOTS-1:0]              et_rsp_data,

  // Copy release at the end of decoding
  output logic              rel_valid,
  output logic [COPY_W-1:0] rel_copy,

  // Software abort by sequence number
  input logic             abort_valid,
  input logic [SEQ_W-1:0] abort_seq,

  // Result record in acceptance order
  output logic                        res_valid,
  input  logic                        res_ready,
  output spb_job_t                    res_job,
  output spb_status_e                 res_status,
  output logic        [   ITER_W-1:0] res_iters,
  output spb_cause_e                  res_cause,
  output logic        [LLR_CNT_W-1:0] res_info_bits,

  // Information bits of converged and failed frames
  output logic               bits_valid,
  input  logic               bits_ready,
  output logic [AXIS_DW-1:0] bits_data,
  output logic               bits_last
);

  localparam int NUM_WR = NUM_LANES + 1;

  // ---------------------------------------------------------------------------
  // Symbol former
  // ---------------------------------------------------------------------------
  logic               former_valid;
  logic               former_ready;
  logic [FRAME_W-1:0] former_frame;
  logic               former_gf256;
  logic [POLY_W-1:0]  former_poly;
  logic [NM_W-1:0]    former_nm;
  logic [COST_W-1:0]  former_offset;
  logic [COL_W-1:0]   former_n;
  logic               inv_valid;
  logic               inv_ready;
  logic [FRAME_W-1:0] inv_frame;
  logic [SYM_W-1:0]   inv_sym;
  logic [SYM_W-1:0]   inv_value;
  logic               chan_valid;
  logic               chan_ready;
  logic [FRAME_W-1:0] chan_frame;
  logic [COL_W-1:0]   chan_col;
  spb_msg_t           chan_msg;
  logic [SYM_W-1:0]   chan_best;
  logic               fdone_valid;
  logic               fdone_ready;
  logic [FRAME_W-1:0] fdone_frame;
  logic               fdone_abort;
  logic               fdone_bad_poly;

  // The inverse table needs no end marker, because its size follows from the field
  logic               inv_last;

  spb_sym_former u_former (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_valid  (former_valid),
    .frame_ready  (former_ready),
    .frame_id     (former_frame),
    .frame_gf256  (former_gf256),
    .frame_poly   (former_poly),
    .frame_nm     (former_nm),
    .frame_offset (former_offset),
    .frame_n      (former_n),
    .llr_valid    (llr_valid),
    .llr_ready    (llr_ready),
    .llr_data     (llr_data),
    .llr_last     (llr_last),
    .llr_abort    (llr_abort),
    .inv_valid    (inv_valid),
    .inv_ready    (inv_ready),
    .inv_frame    (inv_frame),
    .inv_sym      (inv_sym),
    .inv_value    (inv_value),
    .inv_last     (inv_last),
    .msg_valid    (chan_valid),
    .msg_ready    (chan_ready),
    .msg_frame    (chan_frame),
    .msg_col      (chan_col),
    .msg_data     (chan_msg),
    .msg_best     (chan_best),
    .done_valid   (fdone_valid),
    .done_ready   (fdone_ready),
    .done_frame   (fdone_frame),
    .done_abort   (fdone_abort),
    .done_bad_poly(fdone_bad_poly)
  );

  // ---------------------------------------------------------------------------
  // Layer scheduler
  // ---------------------------------------------------------------------------
  logic            [NUM_LANES-1:0]               mem_rd_valid;
  logic            [NUM_LANES-1:0]               mem_rd_ready;
  logic            [NUM_LANES-1:0][MSG_VA_W-1:0] mem_rd_addr;
  logic            [NUM_LANES-1:0]               mem_rsp_valid;
  logic            [NUM_LANES-1:0]               mem_rsp_ready;
  spb_msg_word_t   [NUM_LANES-1:0]               mem_rsp_data;
  logic            [NUM_WR-1:0]                  mem_wr_valid;
  logic            [NUM_WR-1:0]                  mem_wr_ready;
  logic            [NUM_WR-1:0][MSG_VA_W-1:0]    mem_wr_addr;
  spb_msg_word_t   [NUM_WR-1:0]                  mem_wr_data;
  logic            [NUM_WR-1:0][WR_USER_W-1:0]   mem_wr_user;
  logic            [NUM_WR-1:0]                  mem_wr_done;
  logic            [NUM_WR-1:0][WR_USER_W-1:0]   mem_wr_done_user;
  logic                                          map_valid;
  logic            [FRAME_W-1:0]                 map_frame;
  logic            [MSG_PAGE_W-1:0]              map_index;
  logic            [MSG_PAGE_W-1:0]              map_page;
  logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] mem_slot_frame;
  logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] mem_sealed_frame;

  logic            [NUM_LANES-1:0]               vn_valid;
  logic            [NUM_LANES-1:0]               vn_ready;
  spb_msg_t        [NUM_LANES-1:0]               vn_channel;
  spb_msg_t        [NUM_LANES-1:0][SIB_MAX-1:0]  vn_sibling;
  logic            [NUM_LANES-1:0][SIB_CNT_W-1:0] vn_count;
  spb_engine_cfg_t [NUM_LANES-1:0]               vn_cfg;
  spb_edge_tag_t   [NUM_LANES-1:0]               vn_tag;

  logic            [NUM_LANES-1:0]               c2v_valid;
  logic            [NUM_LANES-1:0]               c2v_ready;
  spb_msg_t        [NUM_LANES-1:0]               c2v_msg;
  spb_edge_tag_t   [NUM_LANES-1:0]               c2v_tag;
  logic            [NUM_LANES-1:0]               dec_valid;
  logic            [NUM_LANES-1:0]               dec_ready;
  logic            [NUM_LANES-1:0][SYM_W-1:0]    dec_sym;
  spb_edge_tag_t   [NUM_LANES-1:0]               dec_tag;
  logic            [NUM_LANES-1:0]               row_valid;
  logic            [NUM_LANES-1:0]               row_ready;
  logic            [NUM_LANES-1:0]               row_satisfied;
  logic            [NUM_LANES-1:0][FRAME_W-1:0]  row_frame;
  logic            [NUM_LANES-1:0][LAYER_W-1:0]  row_layer;
  logic            [NUM_LANES-1:0][ITER_W-1:0]   row_iter;
  spb_frame_info_t [NUM_FRAMES-1:0]              frame_info;

  spb_layer_sched u_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job             (job),
    .job_hdr         (job_hdr),
    .job_der         (job_der),
    .abort_valid     (abort_valid),
    .abort_seq       (abort_seq),
    .llr_fire        (llr_valid && llr_ready),
    .llr_end         (llr_last || llr_abort),
    .llr_abort       (llr_abort),
    .llr_cause       (llr_cause),
    .former_valid    (former_valid),
    .former_ready    (former_ready),
    .former_frame    (former_frame),
    .former_gf256    (former_gf256),
    .former_poly     (former_poly),
    .former_nm       (former_nm),
    .former_offset   (former_offset),
    .former_n        (former_n),
    .inv_valid       (inv_valid),
    .inv_ready       (inv_ready),
    .inv_frame       (inv_frame),
    .inv_sym         (inv_sym),
    .inv_value       (inv_value),
    .chan_valid      (chan_valid),
    .chan_ready      (chan_ready),
    .chan_frame      (chan_frame),
    .chan_col        (chan_col),
    .chan_msg        (chan_msg),
    .chan_best       (chan_best),
    .fdone_valid     (fdone_valid),
    .fdone_ready     (fdone_ready),
    .fdone_frame     (fdone_frame),
    .fdone_abort     (fdone_abort),
    .fdone_bad_poly  (fdone_bad_poly),
    .et_req_valid    (et_req_valid),
    .et_req_ready    (et_req_ready),
    .et_req_copy     (et_req_copy),
    .et_req_addr     (et_req_addr),
    .et_rsp_valid    (et_rsp_valid),
    .et_rsp_data     (et_rsp_data),
    .rel_valid       (rel_valid),
    .rel_copy        (rel_copy),
    .mem_rd_valid    (mem_rd_valid),
    .mem_rd_ready    (mem_rd_ready),
    .mem_rd_addr     (mem_rd_addr),
    .mem_rsp_valid   (mem_rsp_valid),
    .mem_rsp_ready   (mem_rsp_ready),
    .mem_rsp_data    (mem_rsp_data),
    .mem_wr_valid    (mem_wr_valid),
    .mem_wr_ready    (mem_wr_ready),
    .mem_wr_addr     (mem_wr_addr),
    .mem_wr_data     (mem_wr_data),
    .mem_wr_user     (mem_wr_user),
    .mem_wr_done     (mem_wr_done),
    .mem_wr_done_user(mem_wr_done_user),
    .map_valid       (map_valid),
    .map_frame       (map_frame),
    .map_index       (map_index),
    .map_page        (map_page),
    .mem_slot_frame  (mem_slot_frame),
    .mem_sealed_frame(mem_sealed_frame),
    .vn_valid        (vn_valid),
    .vn_ready        (vn_ready),
    .vn_channel      (vn_channel),
    .vn_sibling      (vn_sibling),
    .vn_count        (vn_count),
    .vn_cfg          (vn_cfg),
    .vn_tag          (vn_tag),
    .c2v_valid       (c2v_valid),
    .c2v_ready       (c2v_ready),
    .c2v_msg         (c2v_msg),
    .c2v_tag         (c2v_tag),
    .dec_valid       (dec_valid),
    .dec_ready       (dec_ready),
    .dec_sym         (dec_sym),
    .dec_tag         (dec_tag),
    .row_valid       (row_valid),
    .row_ready       (row_ready),
    .row_satisfied   (row_satisfied),
    .row_frame       (row_frame),
    .row_layer       (row_layer),
    .row_iter        (row_iter),
    .frame_info      (frame_info),
    .res_valid       (res_valid),
    .res_ready       (res_ready),
    .res_job         (res_job),
    .res_status      (res_status),
    .res_iters       (res_iters),
    .res_cause       (res_cause),
    .res_info_bits   (res_info_bits),
    .bits_valid      (bits_valid),
    .bits_ready      (bits_ready),
    .bits_data       (bits_data),
    .bits_last       (bits_last)
  );

  // ---------------------------------------------------------------------------
  // Message memory
  // ---------------------------------------------------------------------------
  spb_msg_mem #(
    .NUM_RD   (NUM_LANES),
    .NUM_WR   (NUM_WR),
    .IN_DEPTH (MSG_IN_DEPTH),
    .WR_USER_W(WR_USER_W)
  ) u_mem (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_req_valid(mem_rd_valid),
    .rd_req_ready(mem_rd_ready),
    .rd_req_addr (mem_rd_addr),
    .rd_rsp_valid(mem_rsp_valid),
    .rd_rsp_ready(mem_rsp_ready),
    .rd_rsp_data (mem_rsp_data),
    .wr_req_valid(mem_wr_valid),
    .wr_req_ready(mem_wr_ready),
    .wr_req_addr (mem_wr_addr),
    .wr_req_data (mem_wr_data),
    .wr_req_user (mem_wr_user),
    .wr_done     (mem_wr_done),
    .wr_done_user(mem_wr_done_user),
    .map_valid   (map_valid),
    .map_frame   (map_frame),
    .map_index   (map_index),
    .map_page    (map_page),
    .slot_frame  (mem_slot_frame),
    .sealed_frame(mem_sealed_frame)
  );

  // ---------------------------------------------------------------------------
  // Lanes: VN unit, multiply, check node, divide, decision, row check
  // ---------------------------------------------------------------------------
  logic            [NUM_LANES-1:0] cn_in_valid;
  logic            [NUM_LANES-1:0] cn_in_ready;
  spb_msg_t        [NUM_LANES-1:0] cn_in_msg;
  spb_engine_cfg_t [NUM_LANES-1:0] cn_in_cfg;
  spb_edge_tag_t   [NUM_LANES-1:0] cn_in_tag;
  logic            [NUM_LANES-1:0] cn_out_valid;
  logic            [NUM_LANES-1:0] cn_out_ready;
  spb_msg_t        [NUM_LANES-1:0] cn_out_msg;
  spb_edge_tag_t   [NUM_LANES-1:0] cn_out_tag;

  // Settings of every frame
  spb_engine_cfg_t [NUM_FRAMES-1:0]             engine_cfg;
  logic            [NUM_FRAMES-1:0][POLY_W-1:0] frame_poly;

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      engine_cfg[f].gf256  = frame_info[f].cfg.gf256;
      engine_cfg[f].nm     = frame_info[f].cfg.nm;
      engine_cfg[f].budget = frame_info[f].cfg.budget;
      engine_cfg[f].offset = frame_info[f].cfg.offset;
      frame_poly[f]        = frame_info[f].cfg.poly;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic                         u_valid;
    logic                         u_ready;
    spb_msg_t                     u_msg;
    spb_edge_tag_t                u_tag;
    logic            [1:0]        u_fork_valid;
    logic            [1:0]        u_fork_ready;
    logic                         u_gf256;
    logic            [POLY_W-1:0] u_poly;
    logic                         v_gf256;
    logic            [POLY_W-1:0] v_poly;
    logic                         v_valid;
    logic                         v_ready;
    spb_msg_t                     v_msg;
    spb_edge_tag_t                v_tag;
    logic                         dq_valid;
    logic                         dq_pop;
    spb_msg_t                     dq_msg;
    logic                         d_in_valid;
    logic                         d_in_ready;
    spb_engine_cfg_t              d_in_cfg;
    logic                         d_valid;
    logic                         d_ready;
    logic            [SYM_W-1:0]  d_sym;
    spb_edge_tag_t                d_tag;
    logic            [1:0]        d_fork_valid;
    logic            [1:0]        d_fork_ready;
    logic                         d_gf256;
    logic            [POLY_W-1:0] d_poly;

    // Forks and frame settings
    spb_lane_links u_links (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_cfg   (engine_cfg),
      .frame_poly  (frame_poly),
      .u_valid     (u_valid),
      .u_ready     (u_ready),
      .u_frame     (u_tag.frame),
      .u_fork_valid(u_fork_valid),
      .u_fork_ready(u_fork_ready),
      .u_gf256     (u_gf256),
      .u_poly      (u_poly),
      .cn_in_frame (cn_in_tag[l].frame),
      .cn_in_cfg   (cn_in_cfg[l]),
      .cn_out_frame(cn_out_tag[l].frame),
      .v_gf256     (v_gf256),
      .v_poly      (v_poly),
      .v_valid     (v_valid),
      .v_ready     (v_ready),
      .v_frame     (v_tag.frame),
      .c2v_valid   (c2v_valid[l]),
      .c2v_ready   (c2v_ready[l]),
      .dq_valid    (dq_valid),
      .dq_pop      (dq_pop),
      .d_in_valid  (d_in_valid),
      .d_in_ready  (d_in_ready),
      .d_in_cfg    (d_in_cfg),
      .d_valid     (d_valid),
      .d_ready     (d_ready),
      .d_frame     (d_tag.frame),
      .d_fork_valid(d_fork_valid),
      .d_fork_ready(d_fork_ready),
      .d_gf256     (d_gf256),
      .d_poly      (d_poly)
    );

    // VN unit
    spb_vn_unit u_vn (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (vn_valid[l]),
      .in_ready  (vn_ready[l]),
      .in_channel(vn_channel[l]),
      .in_sibling(vn_sibling[l]),
      .in_count  (vn_count[l]),
      .in_cfg    (vn_cfg[l]),
      .in_tag    (vn_tag[l]),
      .out_valid (u_valid),
      .out_ready (u_ready),
      .out_msg   (u_msg),
      .out_tag   (u_tag)
    );

    // Decision queue in RAM, U entries and compensation
    spb_decision_queue #(
      .DEPTH(DQ_DEPTH)
    ) u_decision_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(u_fork_valid[1]),
      .push_ready(u_fork_ready[1]),
      .push_data (u_msg),
      .pop_valid (dq_valid),
      .pop_ready (dq_pop),
      .pop_data  (dq_msg)
    );

    // Multiply before the check node
    spb_gf_perm u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (u_fork_valid[0]),
      .in_ready (u_fork_ready[0]),
      .in_msg   (u_msg),
      .in_coef  (u_tag.coef),
      .in_gf256 (u_gf256),
      .in_poly  (u_poly),
      .in_tag   (u_tag),
      .out_valid(cn_in_valid[l]),
      .out_ready(cn_in_ready[l]),
      .out_msg  (cn_in_msg[l]),
      .out_tag  (cn_in_tag[l])
    );

    // Divide after the check node
    spb_gf_perm u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cn_out_valid[l]),
      .in_ready (cn_out_ready[l]),
      .in_msg   (cn_out_msg[l]),
      .in_coef  (cn_out_tag[l].coef_inv),
      .in_gf256 (v_gf256),
      .in_poly  (v_poly),
      .in_tag   (cn_out_tag[l]),
      .out_valid(v_valid),
      .out_ready(v_ready),
      .out_msg  (v_msg),
      .out_tag  (v_tag)
    );

    assign c2v_msg[l] = v_msg;
    assign c2v_tag[l] = v_tag;

    spb_decision u_decision (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d_in_valid),
      .in_ready (d_in_ready),
      .in_u     (dq_msg),
      .in_c2v   (v_msg),
      .in_cfg   (d_in_cfg),
      .in_tag   (v_tag),
      .out_valid(d_valid),
      .out_ready(d_ready),
      .out_sym  (d_sym),
      .out_tag  (d_tag)
    );

    // Decision to the retire side and to the row check
    assign dec_valid[l]    = d_fork_valid[0];
    assign d_fork_ready[0] = dec_ready[l];
    assign dec_sym[l]      = d_sym;
    assign dec_tag[l]      = d_tag;

    // The row result comes back on its own lane, so its lane field is not needed
    logic [2:0] row_lane;

    spb_syndrome u_syndrome (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (d_fork_valid[1]),
      .in_ready     (d_fork_ready[1]),
      .in_decision  (d_sym),
      .in_coef      (d_tag.coef),
      .in_gf256     (d_gf256),
      .in_poly      (d_poly),
      .in_tag       (d_tag),
      .out_valid    (row_valid[l]),
      .out_ready    (row_ready[l]),
      .out_satisfied(row_satisfied[l]),
      .out_frame    (row_frame[l]),
      .out_layer    (row_layer[l]),
      .out_iter     (row_iter[l]),
      .out_lane     (row_lane)
    );
  end

  // ---------------------------------------------------------------------------
  // Check node array
  // ---------------------------------------------------------------------------
  spb_cn_array u_cn (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cn_in_valid),
    .in_ready (cn_in_ready),
    .in_msg   (cn_in_msg),
    .in_cfg   (cn_in_cfg),
    .in_tag   (cn_in_tag),
    .out_valid(cn_out_valid),
    .out_ready(cn_out_ready),
    .out_msg  (cn_out_msg),
    .out_tag  (cn_out_tag)
  );

endmodule
