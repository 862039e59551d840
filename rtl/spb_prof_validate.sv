// =============================================================================
// spb_prof_validate.sv : profile validation and derived tables
// =============================================================================

module spb_prof_validate
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Command and the header of the copy
  input  logic                                          start,
  input  logic              [ FIELD_M_W-1:0]            hdr_m,
  input  logic              [    POLY_W-1:0]            hdr_poly,
  input  logic              [     COL_W-1:0]            hdr_n,
  input  logic              [     ROW_W-1:0]            hdr_mrows,
  input  logic              [      NM_W-1:0]            hdr_nm,
  input  logic              [  BUDGET_W-1:0]            hdr_budget,
  input  logic              [    ITER_W-1:0]            hdr_iter_limit,
  input  logic              [           3:0][COL_W-1:0] hdr_punct,
  input  logic              [EDGE_CNT_W-1:0]            hdr_edges,
  input  logic                                          hdr_encodable,
  output logic                                          done,
  output spb_prof_cause_e                               done_cause,
  output spb_prof_derived_t                             done_derived,

  // Edge table of the copy under validation
  output logic                         ram_req,
  output logic                         ram_we,
  output logic           [ETAB_AW-1:0] ram_addr,
  output spb_etab_word_t               ram_wdata,
  input  spb_etab_word_t               ram_rdata
);

  localparam int LANE_W = $clog2(EDGES_PER_WORD);
  localparam int COL_AW = $clog2(N_MAX);
  localparam int FILL_W = 4;
  localparam int FILL_WORDS = ETAB_CWT_WORDS + ETAB_MASK_WORDS;
  localparam int POLY_STEP_W = SYM_W;
  localparam int M_SMALL = 6;
  localparam int M_LARGE = 8;
  localparam int MASK_WORD_W = $clog2(MASKS_PER_WORD);

  typedef logic [EDGES_PER_WORD-1:0][EDGE_ENTRY_W-1:0] etab_entries_t;

  localparam logic [EDGE_CNT_W-1:0] LAYERS_LIMIT = EDGE_CNT_W'(unsigned'(L_MAX));

  typedef enum logic [3:0] {
    V_IDLE,
    V_HEADER,
    V_POLY,
    V_WAIT,
    V_SCAN,
    V_DRAIN,
    V_FILL,
    V_FIX_READ,
    V_FIX_WRITE,
    V_LINK_READ,
    V_LINK_LOAD,
    V_LINK_COL,
    V_LINK_UPDATE,
    V_LINK_WRITE,
    V_DONE
  } state_e;

  state_e state_q;
  state_e state_d;

  // ---------------------------------------------------------------------------
  // Header rules
  // ---------------------------------------------------------------------------
  logic field_bad;
  logic degree_bad;
  logic length_bad;
  logic header_bad;
  logic count_bad;

  always_comb begin
    field_bad = hdr_m != FIELD_M_W'(unsigned'(M_SMALL)) && hdr_m != FIELD_M_W'(unsigned'(M_LARGE));

    // Degree m, and x invertible
    if (hdr_m == FIELD_M_W'(unsigned'(M_LARGE))) begin
      degree_bad = !hdr_poly[M_LARGE] || !hdr_poly[0];
    end else begin
      degree_bad = hdr_poly[M_LARGE:M_SMALL] != 3'b001 || !hdr_poly[0];
    end

    length_bad = hdr_n == '0 || hdr_n > COL_W'(unsigned'(N_MAX))
              || (hdr_m == FIELD_M_W'(unsigned'(M_LARGE)) && hdr_n > COL_W'(unsigned'(CODE_BITS_MAX / M_LARGE)));

    header_bad = hdr_mrows == '0 || hdr_mrows >= hdr_n || hdr_mrows > ROW_W'(unsigned'(M_MAX))
              || hdr_nm < NM_W'(unsigned'(NM_MIN)) || hdr_nm > NM_W'(unsigned'(NM_MAX))
              || BUDGET_W'(hdr_nm) > hdr_budget || hdr_budget > {hdr_nm, 1'b0}
              || hdr_iter_limit == '0;
    for (int rv = 0; rv < 4; rv++) begin
      if (hdr_punct[rv] >= hdr_mrows) begin
        header_bad = 1'b1;
      end
    end

    count_bad = hdr_edges == '0 || hdr_edges > EDGE_CNT_W'(unsigned'(E_MAX));
  end

  logic                    field_bad_q;
  logic                    length_bad_q;
  logic                    header_bad_q;
  logic                    count_bad_q;
  logic                    gf256_q;
  logic [COL_W-1:0]        n_q;
  logic [ROW_W-1:0]        mrows_q;
  logic [COL_W-1:0]        k_q;
  logic [EDGE_CNT_W-1:0]   last_edge_q;
  logic                    encodable_q;

  always_ff @(posedge clk) begin
    if (state_q == V_HEADER) begin
      field_bad_q  <= field_bad;
      length_bad_q <= length_bad;
      header_bad_q <= header_bad;
      count_bad_q  <= count_bad;
      gf256_q      <= hdr_m == FIELD_M_W'(unsigned'(M_LARGE));
      n_q          <= hdr_n;
      mrows_q      <= hdr_mrows;
      k_q          <= hdr_n - hdr_mrows;
      last_edge_q  <= hdr_edges - EDGE_CNT_W'(1'b1);
      encodable_q  <= hdr_encodable;
    end
  end

  // ---------------------------------------------------------------------------
  // Polynomial order
  // ---------------------------------------------------------------------------
  // x is stepped through its powers. The polynomial is primitive when the
  // first power equal to 1 is x^(q-1).
  logic [POLY_W-1:0]      poly_q;
  logic [SYM_W-1:0]       poly_x_q;
  logic [POLY_W-1:0]      poly_x_shift;
  logic [SYM_W-1:0]       poly_x_next;
  logic [POLY_STEP_W-1:0] poly_step_q;
  logic                   poly_last;
  logic                   poly_bad_q;
  logic                   poly_fail;
  logic                   header_fail;

  always_comb begin
    poly_x_shift = {poly_x_q, 1'b0};
    if (gf256_q ? poly_x_shift[M_LARGE] : poly_x_shift[M_SMALL]) begin
      poly_x_shift = poly_x_shift ^ poly_q;
    end
    poly_x_next = poly_x_shift[SYM_W-1:0];
    poly_last   = poly_step_q == (gf256_q ? POLY_STEP_W'(unsigned'((1 << M_LARGE) - 1))
                                          : POLY_STEP_W'(unsigned'((1 << M_SMALL) - 1)));
    poly_fail   = poly_bad_q || (poly_x_next == SYM_W'(1'b1)) != poly_last;
    header_fail = poly_fail || length_bad_q || header_bad_q || count_bad_q;
  end

  always_ff @(posedge clk) begin
    if (state_q == V_HEADER) begin
      poly_q      <= hdr_poly;
      poly_x_q    <= SYM_W'(1'b1);
      poly_step_q <= POLY_STEP_W'(1'b1);
      poly_bad_q  <= degree_bad;
    end else if (state_q == V_POLY) begin
      poly_x_q    <= poly_x_next;
      poly_step_q <= poly_step_q + POLY_STEP_W'(1'b1);
      poly_bad_q  <= poly_fail;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge word reader
  // ---------------------------------------------------------------------------
  // Words are read in order and wrap to word 0 after the last edge word. A
  // word read ahead is registered in the cycle it arrives and waits there.
  logic                   scan_run_q;
  logic                   scan_stop;
  logic                   scan_write;
  logic                   read_issue;
  logic [ETAB_AW-1:0]     read_word_q;
  logic                   next_valid_q;
  logic [ETAB_AW-1:0]     next_word_q;
  logic                   read_pending_q;
  spb_etab_word_t         next_data_q;
  etab_entries_t          word_q;
  logic                   word_valid_q;
  logic [ETAB_AW-1:0]     word_index_q;
  logic [LANE_W-1:0]      lane_q;
  logic                   edge_fire;
  logic                   edge_last;
  logic                   word_consumed;
  logic                   word_load;
  logic [ETAB_AW-1:0]     last_word;
  logic [LANE_W-1:0]      last_lane;

  assign last_word     = last_edge_q[EDGE_CNT_W-1:LANE_W];
  assign last_lane     = last_edge_q[LANE_W-1:0];
  assign edge_fire     = scan_run_q && word_valid_q;
  assign edge_last     = word_index_q == last_word && lane_q == last_lane;
  assign word_consumed = edge_fire && (edge_last || lane_q == LANE_W'(unsigned'(EDGES_PER_WORD - 1)));
  assign word_load     = state_q == V_SCAN && (!word_valid_q || word_consumed) && next_valid_q;
  assign read_issue    = state_q == V_SCAN && scan_run_q && !scan_write
                      && (!next_valid_q || word_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_run_q     <= 1'b0;
      next_valid_q   <= 1'b0;
      word_valid_q   <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;

      if (state_q == V_POLY && poly_last) begin
        scan_run_q <= !header_fail;
      end else if (scan_stop) begin
        scan_run_q <= 1'b0;
      end

      if (state_q == V_HEADER) begin
        next_valid_q <= 1'b0;
      end else if (read_issue) begin
        next_valid_q <= 1'b1;
      end else if (word_load) begin
        next_valid_q <= 1'b0;
      end

      if (state_q == V_HEADER) begin
        word_valid_q <= 1'b0;
      end else if (word_load) begin
        word_valid_q <= 1'b1;
      end else if (word_consumed) begin
        word_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan
  // ---------------------------------------------------------------------------
  logic                   fail_col;
  logic                   fail_coef;
  logic                   fail_row_weight;
  logic                   fail_row_count;
  logic                   fail_layer;
  logic                   fail_shared;
  logic                   fail_pivot;
  logic [EDGE_CNT_W-1:0]  layers;
  logic [DEP_DEPTH*DEP_DEPTH-1:0] head_mask;
  logic                   mask_write;
  logic [2:0]             mask_index;
  spb_etab_word_t         mask_word;
  logic                   first_write;
  logic [COL_AW-1:0]      first_col;
  logic [EDGE_W-1:0]      first_index;
  logic [FILL_W-1:0]      fill_q;
  logic                   fill_valid;
  spb_etab_word_t         fill_word;
  logic                   fill_bad;
  logic                   scan_ready;
  logic [1:0]             drain_q;

  assign scan_write = mask_write;

  spb_prof_scan u_scan (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (state_q == V_HEADER),
    .run            (scan_run_q),
    .gf256          (gf256_q),
    .n              (n_q),
    .k              (k_q),
    .mrows          (mrows_q),
    .ready          (scan_ready),
    .edge_valid     (edge_fire),
    .edge_in        (word_q[lane_q][EDGE_SW_BITS-1:0]),
    .edge_index     ({word_index_q, lane_q}),
    .edge_last      (edge_last),
    .stop           (scan_stop),
    .fail_col       (fail_col),
    .fail_coef      (fail_coef),
    .fail_row_weight(fail_row_weight),
    .fail_row_count (fail_row_count),
    .fail_layer     (fail_layer),
    .fail_shared    (fail_shared),
    .fail_pivot     (fail_pivot),
    .layers         (layers),
    .head_mask      (head_mask),
    .mask_write     (mask_write),
    .mask_index     (mask_index),
    .mask_word      (mask_word),
    .first_write    (first_write),
    .first_col      (first_col),
    .first_index    (first_index),
    .fill_start     (state_q == V_DRAIN && drain_q == 2'd3),
    .fill_valid     (fill_valid),
    .fill_word      (fill_word),
    .fill_bad       (fill_bad)
  );

  // ---------------------------------------------------------------------------
  // Column weight and mask words
  // ---------------------------------------------------------------------------
  // Weight words are written as the scan delivers them. Mask words above the
  // last layer are written as zero.
  logic                   fill_is_mask;
  logic [2:0]             fill_mask_index;
  logic [3:0]             mask_words_used;
  logic                   fill_write;
  logic                   fill_step;
  logic                   fail_col_weight_q;

  always_comb begin
    fill_is_mask    = fill_q >= FILL_W'(unsigned'(ETAB_CWT_WORDS));
    fill_mask_index = 3'(fill_q - FILL_W'(unsigned'(ETAB_CWT_WORDS)));
    mask_words_used = 4'((layers + EDGE_CNT_W'(unsigned'(MASKS_PER_WORD - 1))) >> MASK_WORD_W);
    fill_write      = fill_is_mask ? layers > LAYERS_LIMIT || {1'b0, fill_mask_index} >= mask_words_used
                                   : fill_valid;
    fill_step       = fill_is_mask || fill_valid;
  end

  always_ff @(posedge clk) begin
    if (state_q == V_HEADER) begin
      fail_col_weight_q <= 1'b0;
    end
    if (state_q == V_DRAIN) begin
      fill_q <= '0;
    end else if (state_q == V_FILL && fill_step) begin
      fill_q <= fill_q + FILL_W'(1'b1);
      if (!fill_is_mask && fill_bad) begin
        fail_col_weight_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column links
  // ---------------------------------------------------------------------------
  // The table is walked backwards. The link of an edge is the edge of its
  // column met last in this walk, or the column's first edge, stored by the
  // scan, when none has been met yet. The scan stores edge 0 as the next
  // link, and edge 0 is the walk's last, so a next link of 0 means none met.
  logic                   col_ram_req;
  logic                   col_ram_we;
  logic [COL_AW-1:0]      col_ram_addr;
  logic [2*EDGE_W-1:0]    col_ram_wdata;
  logic [2*EDGE_W-1:0]    col_ram_rdata;
  logic [ETAB_AW-1:0]     link_word_q;
  logic [LANE_W-1:0]      link_lane_q;
  logic [EDGE_W-1:0]      link_first;
  logic [EDGE_W-1:0]      link_next;
  logic [EDGE_W-1:0]      link_value;
  logic [COL_AW-1:0]      link_col;
  logic                   seen;

  assign link_col   = word_q[link_lane_q][COL_AW-1:0];
  assign link_first = col_ram_rdata[2*EDGE_W-1:EDGE_W];
  assign link_next  = col_ram_rdata[EDGE_W-1:0];
  assign seen       = link_next != '0;
  assign link_value = seen ? link_next : link_first;

  always_comb begin
    col_ram_req   = 1'b0;
    col_ram_we    = 1'b0;
    col_ram_addr  = link_col;
    col_ram_wdata = {link_first, link_word_q, link_lane_q};
    if (first_write) begin
      col_ram_req   = 1'b1;
      col_ram_we    = 1'b1;
      col_ram_addr  = first_col;
      col_ram_wdata = {first_index, EDGE_W'(1'b0)};
    end else if (state_q == V_LINK_COL) begin
      col_ram_req = 1'b1;
    end else if (state_q == V_LINK_UPDATE) begin
      col_ram_req = 1'b1;
      col_ram_we  = 1'b1;
    end
  end

  spb_ram #(
    .DEPTH(N_MAX),
    .WIDTH(2 * EDGE_W)
  ) u_col_ram (
    .clk  (clk),
    .req  (col_ram_req),
    .we   (col_ram_we),
    .addr (col_ram_addr),
    .wdata(col_ram_wdata),
    .rdata(col_ram_rdata)
  );

  // The scan and the link walk share the word buffer
  always_ff @(posedge clk) begin
    if (state_q == V_HEADER) begin
      read_word_q <= '0;
    end else if (read_issue) begin
      read_word_q <= (read_word_q == last_word) ? '0 : read_word_q + ETAB_AW'(1'b1);
      next_word_q <= read_word_q;
    end

    if (read_pending_q) begin
      next_data_q <= ram_rdata;
    end

    if (word_load) begin
      word_q       <= etab_entries_t'(read_pending_q ? ram_rdata : next_data_q);
      word_index_q <= next_word_q;
      lane_q       <= '0;
    end else if (edge_fire) begin
      lane_q <= lane_q + LANE_W'(1'b1);
    end else if (state_q == V_LINK_LOAD) begin
      word_q <= etab_entries_t'(ram_rdata);
    end else if (state_q == V_LINK_UPDATE) begin
      word_q[link_lane_q][EDGE_ENTRY_W-1:EDGE_SW_BITS] <= link_value;
    end

    if (state_q == V_FIX_WRITE) begin
      link_word_q <= last_word;
    end else if (state_q == V_LINK_WRITE) begin
      link_word_q <= link_word_q - ETAB_AW'(1'b1);
    end

    if (state_q == V_LINK_LOAD) begin
      link_lane_q <= (link_word_q == last_word) ? last_lane : LANE_W'(unsigned'(EDGES_PER_WORD - 1));
    end else if (state_q == V_LINK_UPDATE) begin
      link_lane_q <= link_lane_q - LANE_W'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = read_word_q;
    ram_wdata = spb_etab_word_t'(word_q);
    case (state_q)
      V_SCAN, V_DRAIN: begin
        if (mask_write) begin
          ram_req   = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = ETAB_AW'(unsigned'(ETAB_MASK_BASE)) + ETAB_AW'(mask_index);
          ram_wdata = mask_word;
        end else if (read_issue) begin
          ram_req = 1'b1;
        end
      end
      V_FILL: begin
        ram_req   = fill_write;
        ram_we    = 1'b1;
        ram_addr  = fill_is_mask ? ETAB_AW'(unsigned'(ETAB_MASK_BASE)) + ETAB_AW'(fill_mask_index)
                                 : ETAB_AW'(unsigned'(ETAB_CWT_BASE)) + ETAB_AW'(fill_q);
        ram_wdata = fill_is_mask ? '0 : fill_word;
      end
      V_FIX_READ: begin
        ram_req  = 1'b1;
        ram_addr = ETAB_AW'(unsigned'(ETAB_MASK_BASE));
      end
      V_FIX_WRITE: begin
        ram_req   = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = ETAB_AW'(unsigned'(ETAB_MASK_BASE));
        ram_wdata = {ram_rdata[ETAB_WORD_W-1:DEP_DEPTH*DEP_DEPTH], head_mask};
      end
      V_LINK_READ: begin
        ram_req  = 1'b1;
        ram_addr = link_word_q;
      end
      V_LINK_WRITE: begin
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = link_word_q;
      end
      V_IDLE, V_HEADER, V_POLY, V_WAIT, V_LINK_LOAD, V_LINK_COL, V_LINK_UPDATE, V_DONE: begin
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The scan pipeline and its last mask write drain for four cycles.
  logic table_fail;

  assign table_fail = fail_col || fail_coef || fail_row_weight || fail_row_count
                   || fail_layer || fail_shared || fail_col_weight_q
                   || (encodable_q && fail_pivot);

  always_comb begin
    state_d = state_q;
    case (state_q)
      V_IDLE: begin
        if (start) begin
          state_d = V_HEADER;
        end
      end
      V_HEADER: begin
        state_d = field_bad ? V_DONE : V_POLY;
      end
      V_POLY: begin
        if (poly_last) begin
          state_d = header_fail ? V_DONE : V_WAIT;
        end
      end
      V_WAIT: begin
        if (scan_ready) begin
          state_d = V_SCAN;
        end
      end
      V_SCAN: begin
        if (scan_stop) begin
          state_d = V_DRAIN;
        end
      end
      V_DRAIN: begin
        if (drain_q == 2'd3) begin
          state_d = V_FILL;
        end
      end
      V_FILL: begin
        if (fill_q == FILL_W'(unsigned'(FILL_WORDS - 1)) && fill_step) begin
          state_d = V_FIX_READ;
        end
      end
      V_FIX_READ: begin
        state_d = table_fail ? V_DONE : V_FIX_WRITE;
      end
      V_FIX_WRITE: begin
        state_d = V_LINK_READ;
      end
      V_LINK_READ: begin
        state_d = V_LINK_LOAD;
      end
      V_LINK_LOAD: begin
        state_d = V_LINK_COL;
      end
      V_LINK_COL: begin
        state_d = V_LINK_UPDATE;
      end
      V_LINK_UPDATE: begin
        state_d = (link_lane_q == '0) ? V_LINK_WRITE : V_LINK_COL;
      end
      V_LINK_WRITE: begin
        state_d = (link_word_q == '0) ? V_DONE : V_LINK_READ;
      end
      V_DONE: begin
        state_d = V_IDLE;
      end
      default: begin
        state_d = V_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= V_IDLE;
      drain_q <= '0;
    end else begin
      state_q <= state_d;
      drain_q <= (state_q == V_DRAIN) ? drain_q + 2'd1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_comb begin
    done_cause = PROF_OK;
    if (field_bad_q) begin
      done_cause = PROF_FIELD;
    end else if (poly_bad_q) begin
      done_cause = PROF_POLY;
    end else if (length_bad_q) begin
      done_cause = PROF_LENGTH;
    end else if (header_bad_q) begin
      done_cause = PROF_HEADER;
    end else if (count_bad_q) begin
      done_cause = PROF_EDGE_COUNT;
    end else if (fail_col) begin
      done_cause = PROF_COL_INDEX;
    end else if (fail_coef) begin
      done_cause = PROF_COEF;
    end else if (fail_row_weight) begin
      done_cause = PROF_ROW_WEIGHT;
    end else if (fail_row_count) begin
      done_cause = PROF_ROW_COUNT;
    end else if (fail_layer) begin
      done_cause = PROF_LAYER;
    end else if (fail_shared) begin
      done_cause = PROF_SHARED_COL;
    end else if (fail_col_weight_q) begin
      done_cause = PROF_COL_WEIGHT;
    end else if (encodable_q && fail_pivot) begin
      done_cause = PROF_PIVOT;
    end
  end

  assign done                = state_q == V_DONE;
  assign done_derived.layers = (done_cause == PROF_OK) ? layers[LAYER_W-1:0] : '0;
  assign done_derived.k      = (done_cause == PROF_OK) ? k_q : '0;

endmodule
