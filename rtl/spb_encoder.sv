// =============================================================================
// spb_encoder.sv : encoder, scan and solve passes per job
// =============================================================================

// Jobs run one at a time: information bits in, scan of the copy's edge table,
// solve of the parity columns, then the codeword stream. The GF tables are
// rebuilt only when a job's field or polynomial differs from the last build.
// A job whose copy is bad or not encodable takes no information beats and
// reads no edge table. It releases its copy at once and completes as
// BAD_PROFILE without a codeword.
module spb_encoder
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic              job_valid,
  output logic              job_ready,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_derived,

  // Information bits, K.m bits from bit 0
  input  logic              info_valid,
  output logic              info_ready,
  input  logic [AXI_DW-1:0] info_data,
  input  logic              info_last,

  // Edge-table read port
  output logic                         et_req_valid,
  input  logic                         et_req_ready,
  output logic           [ COPY_W-1:0] et_req_copy,
  output logic           [ETAB_AW-1:0] et_req_addr,
  input  logic                         et_rsp_valid,
  input  spb_etab_word_t               et_rsp_data,

  // Copy release
  output logic              rel_valid,
  output logic [COPY_W-1:0] rel_copy,

  // Codeword without the punctured parity columns
  output logic              cw_valid,
  input  logic              cw_ready,
  output logic [AXI_DW-1:0] cw_data,
  output logic              cw_last,

  // Completion
  output logic     done_valid,
  input  logic     done_ready,
  output spb_cpl_t done_cpl
);

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = FIELD_M_W'(unsigned'(8));
  localparam int BEAT_BITS_W = $clog2(BEAT_W);

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_SETUP,
    ENC_INFO,
    ENC_SCAN,
    ENC_SOLVE,
    ENC_OUT,
    ENC_DONE
  } enc_state_e;

  function automatic logic [BIT_CNT_W-1:0] times_m(input logic [COL_W-1:0] symbols, input logic gf256);
    logic [BIT_CNT_W-1:0] wide;
    wide = BIT_CNT_W'(symbols);
    return gf256 ? (wide << 3) : (wide << 2) + (wide << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Job record
  // ---------------------------------------------------------------------------
  enc_state_e            state_q;
  logic                  refused_q;
  logic                  refuse_rel_q;
  logic                  job_fire;
  logic                  job_refused;

  logic [SEQ_W-1:0]      seq_q;
  logic [RING_W-1:0]     ring_q;
  logic [TAG_W-1:0]      tag_q;
  logic [SLOT_W-1:0]     slot_q;
  logic [GEN_W-1:0]      gen_q;
  spb_cause_e            cause_q;
  logic [COPY_W-1:0]     copy_q;
  logic                  gf256_q;
  logic [POLY_W-1:0]     poly_q;
  logic [COL_W-1:0]      k_q;
  logic [ROW_W-1:0]      rows_q;
  logic [COL_W-1:0]      punct_q;
  logic [COL_W-1:0]      sent_q;           // N - P(RV)
  logic [EDGE_CNT_W-1:0] edges_q;
  logic [BIT_CNT_W-1:0]  info_bits;
  logic [BIT_CNT_W-1:0]  info_bits_q;
  logic [BIT_CNT_W-1:0]  sent_bits_q;
  logic [BEAT_CNT_W-1:0] beats_q;

  assign job_ready   = state_q == ENC_IDLE;
  assign job_fire    = job_valid && job_ready;
  assign job_refused = !job.copy_ok || !job_hdr.encodable;
  assign info_bits   = times_m(k_q, gf256_q);

  always_ff @(posedge clk) begin
    if (job_fire) begin
      seq_q   <= job.seq;
      ring_q  <= job.ring;
      tag_q   <= job.tag;
      slot_q  <= job.slot;
      gen_q   <= job.gen;
      cause_q <= job.copy_ok ? CAUSE_NOT_ENCODABLE : job.copy_cause;
      copy_q  <= job.copy;
      gf256_q <= job_hdr.m == FIELD_GF256;
      poly_q  <= job_hdr.poly;
      k_q     <= job_derived.k;
      rows_q  <= job_hdr.mrows;
      punct_q <= job_hdr.punct[job.rv];
      sent_q  <= job_hdr.n - job_hdr.punct[job.rv];
      edges_q <= job_hdr.edges;
    end
    if (state_q == ENC_SETUP) begin
      info_bits_q <= info_bits;
      sent_bits_q <= times_m(sent_q, gf256_q);
    end
    if (state_q == ENC_INFO) begin
      beats_q <= BEAT_CNT_W'(sent_bits_q >> BEAT_BITS_W) + BEAT_CNT_W'(sent_bits_q[BEAT_BITS_W-1:0] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------
  logic info_done;
  logic scan_done;
  logic pack_done;
  logic out_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ENC_IDLE;
      refused_q    <= 1'b0;
      refuse_rel_q <= 1'b0;
    end else begin
      refuse_rel_q <= job_fire && job_refused;
      case (state_q)
        ENC_IDLE: begin
          if (job_fire) begin
            refused_q <= job_refused;
            state_q   <= job_refused ? ENC_DONE : ENC_SETUP;
          end
        end
        ENC_SETUP: state_q <= ENC_INFO;
        ENC_INFO:  if (info_done) state_q <= ENC_SCAN;
        ENC_SCAN:  if (scan_done) state_q <= ENC_SOLVE;
        ENC_SOLVE: if (pack_done) state_q <= ENC_OUT;
        ENC_OUT:   if (out_done) state_q <= ENC_DONE;
        ENC_DONE:  if (done_ready) state_q <= ENC_IDLE;
        default:   state_q <= ENC_IDLE;
      endcase
    end
  end

  assign done_valid           = state_q == ENC_DONE;
  assign done_cpl.seq         = seq_q;
  assign done_cpl.ring        = ring_q;
  assign done_cpl.tag         = tag_q;
  assign done_cpl.status      = refused_q ? ST_BAD_PROFILE : ST_CONVERGED;
  assign done_cpl.iters       = '0;
  assign done_cpl.gen         = gen_q;
  assign done_cpl.cause       = refused_q ? cause_q : CAUSE_NONE;
  assign done_cpl.harq_erased = 1'b0;
  assign done_cpl.op          = OP_ENCODE;
  assign done_cpl.slot        = slot_q;

  // ---------------------------------------------------------------------------
  // GF tables
  // ---------------------------------------------------------------------------
  logic              build_pending_q;
  logic [POLY_W-1:0] built_poly_q;
  logic              build_ready;
  logic              tables_valid;
  logic              tables_gf256;
  logic              lookup_valid;
  logic              lookup_ready;
  logic [SYM_W-1:0]  lookup_sym;
  logic              lookup_rsp_valid;
  logic              lookup_rsp_ready;
  logic [SYM_W-1:0]  lookup_rsp_inv;

  // Answers come back in request order, and validated profiles have primitive
  // polynomials, so the echoed symbol and the primitive flag are not read.
  logic [SYM_W-1:0]  lookup_rsp_sym;
  logic              tables_primitive;
  logic              tables_match;

  assign tables_match = tables_valid && tables_gf256 == gf256_q && built_poly_q == poly_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_pending_q <= 1'b0;
    end else if (state_q == ENC_SETUP) begin
      build_pending_q <= !tables_match;
    end else if (build_pending_q && build_ready) begin
      build_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (build_pending_q && build_ready) begin
      built_poly_q <= poly_q;
    end
  end

  spb_gf_tables u_gf_tables (
    .clk             (clk),
    .rst_n           (rst_n),
    .build_valid     (build_pending_q),
    .build_ready     (build_ready),
    .build_gf256     (gf256_q),
    .build_poly      (poly_q),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .lookup_sym      (lookup_sym),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_ready(lookup_rsp_ready),
    .lookup_rsp_sym  (lookup_rsp_sym),
    .lookup_rsp_inv  (lookup_rsp_inv),
    .tables_valid    (tables_valid),
    .tables_gf256    (tables_gf256),
    .tables_primitive(tables_primitive)
  );

  // ---------------------------------------------------------------------------
  // Information bits
  // ---------------------------------------------------------------------------
  logic                   sym_we;
  logic [SYM_WORD_AW-1:0] sym_addr;
  logic [SYM_WORD_W-1:0]  sym_wdata;
  logic                   info_beat_we;
  logic [BEAT_AW-1:0]     info_beat_addr;
  logic [BEAT_W-1:0]      info_beat_wdata;
  logic [BEAT_W-1:0]      info_tail;

  spb_enc_info u_info (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (state_q == ENC_SETUP),
    .start_gf256(gf256_q),
    .start_k    (k_q),
    .start_bits (info_bits),
    .done       (info_done),
    .info_valid (info_valid),
    .info_ready (info_ready),
    .info_data  (info_data),
    .info_last  (info_last),
    .sym_we     (sym_we),
    .sym_addr   (sym_addr),
    .sym_wdata  (sym_wdata),
    .beat_we    (info_beat_we),
    .beat_addr  (info_beat_addr),
    .beat_wdata (info_beat_wdata),
    .tail       (info_tail)
  );

  // ---------------------------------------------------------------------------
  // Scan pass
  // ---------------------------------------------------------------------------
  logic                 scan_rel;
  logic                 col_we;
  logic [ROW_IDX_W-1:0] col_addr;
  spb_enc_col_t         col_wdata;
  logic                 edge_we;
  logic [EDGE_W-1:0]    edge_addr;
  spb_enc_edge_t        edge_wdata;
  logic                 acc_we;
  logic [ROW_IDX_W-1:0] acc_row;
  logic [SYM_W-1:0]     acc_wdata;

  spb_enc_scan u_scan (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (state_q == ENC_SETUP),
    .start_copy      (copy_q),
    .start_edges     (edges_q),
    .start_k         (k_q),
    .start_rows      (rows_q),
    .go              (state_q == ENC_SCAN),
    .gf256           (gf256_q),
    .poly            (poly_q),
    .done            (scan_done),
    .et_req_valid    (et_req_valid),
    .et_req_ready    (et_req_ready),
    .et_req_copy     (et_req_copy),
    .et_req_addr     (et_req_addr),
    .et_rsp_valid    (et_rsp_valid),
    .et_rsp_data     (et_rsp_data),
    .rel_valid       (scan_rel),
    .sym_we          (sym_we),
    .sym_addr        (sym_addr),
    .sym_wdata       (sym_wdata),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .lookup_sym      (lookup_sym),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_ready(lookup_rsp_ready),
    .lookup_rsp_inv  (lookup_rsp_inv),
    .col_we          (col_we),
    .col_addr        (col_addr),
    .col_wdata       (col_wdata),
    .edge_we         (edge_we),
    .edge_addr       (edge_addr),
    .edge_wdata      (edge_wdata),
    .acc_we          (acc_we),
    .acc_row         (acc_row),
    .acc_wdata       (acc_wdata)
  );

  assign rel_valid = scan_rel || refuse_rel_q;
  assign rel_copy  = copy_q;

  // ---------------------------------------------------------------------------
  // Solve pass and packing
  // ---------------------------------------------------------------------------
  logic               solve_start;
  logic               par_valid;
  logic [SYM_W-1:0]   par_data;
  logic               par_last;
  logic               pack_beat_we;
  logic [BEAT_AW-1:0] pack_beat_addr;
  logic [BEAT_W-1:0]  pack_beat_wdata;

  assign solve_start = state_q == ENC_SCAN && scan_done;

  spb_enc_solve u_solve (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (solve_start),
    .start_rows (rows_q),
    .start_punct(punct_q),
    .gf256      (gf256_q),
    .poly       (poly_q),
    .col_we     (col_we),
    .col_addr   (col_addr),
    .col_wdata  (col_wdata),
    .edge_we    (edge_we),
    .edge_addr  (edge_addr),
    .edge_wdata (edge_wdata),
    .acc_we     (acc_we),
    .acc_row    (acc_row),
    .acc_wdata  (acc_wdata),
    .sym_valid  (par_valid),
    .sym_data   (par_data),
    .sym_last   (par_last)
  );

  spb_enc_pack u_pack (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (solve_start),
    .start_gf256(gf256_q),
    .start_bits (info_bits_q),
    .start_tail (info_tail),
    .done       (pack_done),
    .sym_valid  (par_valid),
    .sym_data   (par_data),
    .sym_last   (par_last),
    .beat_we    (pack_beat_we),
    .beat_addr  (pack_beat_addr),
    .beat_wdata (pack_beat_wdata)
  );

  // ---------------------------------------------------------------------------
  // Codeword stream
  // ---------------------------------------------------------------------------
  spb_enc_out u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .info_we    (info_beat_we),
    .info_addr  (info_beat_addr),
    .info_wdata (info_beat_wdata),
    .pack_we    (pack_beat_we),
    .pack_addr  (pack_beat_addr),
    .pack_wdata (pack_beat_wdata),
    .start      (state_q == ENC_SOLVE && pack_done),
    .start_beats(beats_q),
    .done       (out_done),
    .cw_valid   (cw_valid),
    .cw_ready   (cw_ready),
    .cw_data    (cw_data),
    .cw_last    (cw_last)
  );

endmodule
