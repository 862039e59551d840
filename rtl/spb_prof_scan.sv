// =============================================================================
// spb_prof_scan.sv : edge table scan of profile validation
// =============================================================================

module spb_prof_scan
  import spb_pkg::*;
#(
  localparam int COL_AW = $clog2(N_MAX)
) (
  input logic clk,
  input logic rst_n,

  // Profile under validation
  input logic             clear,
  input logic             run,
  input logic             gf256,
  input logic [COL_W-1:0] n,
  input logic [COL_W-1:0] k,
  input logic [ROW_W-1:0] mrows,

  // Edge stream, cyclic over the table
  input logic                    edge_valid,
  input logic [EDGE_SW_BITS-1:0] edge_in,
  input logic [      EDGE_W-1:0] edge_index,
  input logic                    edge_last,

  // Results
  output logic                           stop,
  output logic                           fail_col,
  output logic                           fail_coef,
  output logic                           fail_row_weight,
  output logic                           fail_row_count,
  output logic                           fail_layer,
  output logic                           fail_shared,
  output logic                           fail_pivot,
  output logic [         EDGE_CNT_W-1:0] layers,
  output logic [DEP_DEPTH*DEP_DEPTH-1:0] head_mask,

  // Mask word of the first pass, written in the next cycle
  output logic                 mask_write,
  output logic           [2:0] mask_index,
  output spb_etab_word_t       mask_word,

  // First edge of a column
  output logic              first_write,
  output logic [COL_AW-1:0] first_col,
  output logic [EDGE_W-1:0] first_index,

  // Column weight word
  input  logic           [    2:0] fill_index,
  input  logic           [COL_W:0] fill_cols,
  output spb_etab_word_t           fill_word,
  output logic                     fill_bad,

  // Columns seen by the link walk
  input  logic              seen_clear,
  input  logic              seen_set,
  input  logic [COL_AW-1:0] seen_col,
  output logic              seen
);

  localparam int PIVOT_W = $clog2(M_MAX);
  localparam int MASK_WORD_W = $clog2(MASKS_PER_WORD);

  // Entry bits written by software
  typedef struct packed {
    logic              layer_last;
    logic              row_last;
    logic [SYM_W-1:0]  coef;
    logic [COL_W-1:0]  col;
  } entry_t;

  localparam logic [EDGE_CNT_W-1:0] LAYERS_LIMIT = EDGE_CNT_W'(unsigned'(L_MAX));

  // ---------------------------------------------------------------------------
  // Column state
  // ---------------------------------------------------------------------------
  // Column bitmaps of the current layer and the four layers before it, column
  // weights, and parity columns already taken as a pivot. The current-layer
  // bitmap serves the link walk after the scan.
  logic [N_MAX-1:0]                  layer_cols_q;
  logic [DEP_DEPTH-1:0][N_MAX-1:0]   history_q;
  logic [N_MAX-1:0][CWT_W-1:0]       weight_q;
  logic [M_MAX-1:0]                  pivot_taken_q;

  // ---------------------------------------------------------------------------
  // Stage A: entry fields
  // ---------------------------------------------------------------------------
  logic                  a_valid_q;
  entry_t                a_edge_q;
  logic [EDGE_W-1:0]     a_index_q;
  logic                  a_last_q;
  logic                  a_col_ok_q;
  logic                  a_parity_q;
  logic [PIVOT_W-1:0]    a_pivot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= edge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (edge_valid) begin
      a_edge_q   <= entry_t'(edge_in);
      a_index_q  <= edge_index;
      a_last_q   <= edge_last;
      a_col_ok_q <= edge_in[COL_W-1:0] < n;
      a_parity_q <= edge_in[COL_W-1:0] >= k;
      a_pivot_q  <= PIVOT_W'(edge_in[COL_W-1:0] - k);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: column look-up
  // ---------------------------------------------------------------------------
  logic [COL_AW-1:0]     a_col_index;
  logic                  b_valid_q;
  entry_t                b_edge_q;
  logic [EDGE_W-1:0]     b_index_q;
  logic                  b_last_q;
  logic                  b_col_ok_q;
  logic                  b_parity_q;
  logic [PIVOT_W-1:0]    b_pivot_q;
  logic                  b_layer_look_q;
  logic [DEP_DEPTH-1:0]  b_history_look_q;
  logic [CWT_W-1:0]      b_weight_look_q;

  assign a_col_index = a_col_ok_q ? a_edge_q.col[COL_AW-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q && run;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_edge_q        <= a_edge_q;
      b_index_q       <= a_index_q;
      b_last_q        <= a_last_q;
      b_col_ok_q      <= a_col_ok_q;
      b_parity_q      <= a_parity_q;
      b_pivot_q       <= a_pivot_q;
      b_layer_look_q  <= layer_cols_q[a_col_index];
      b_weight_look_q <= weight_q[a_col_index];
      for (int d = 0; d < DEP_DEPTH; d++) begin
        b_history_look_q[d] <= history_q[d][a_col_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: forwarding
  // ---------------------------------------------------------------------------
  // The look-up of stage B misses the update made by the edge just before, so
  // that update is applied here.
  logic                  c_fire;
  logic                  c_first_pass;
  logic [COL_AW-1:0]     c_col;
  logic                  layer_end;
  logic                  prev_valid_q;
  logic [COL_W-1:0]      prev_col_q;
  logic                  prev_col_ok_q;
  logic                  prev_layer_end_q;
  logic                  prev_first_pass_q;
  logic                  same_col;
  logic                  layer_seen;
  logic [DEP_DEPTH-1:0]  history_seen;
  logic [CWT_W-1:0]      weight_seen;
  logic                  ext_q;

  assign c_fire       = b_valid_q && run;
  assign c_first_pass = !ext_q;
  assign c_col        = b_edge_q.col[COL_AW-1:0];
  assign layer_end    = b_edge_q.layer_last;

  always_comb begin
    same_col = prev_valid_q && prev_col_ok_q && b_col_ok_q && prev_col_q == b_edge_q.col;

    if (prev_valid_q && prev_layer_end_q) begin
      layer_seen   = 1'b0;
      history_seen = {b_history_look_q[DEP_DEPTH-2:0], b_layer_look_q || same_col};
    end else begin
      layer_seen   = b_layer_look_q || same_col;
      history_seen = b_history_look_q;
    end

    weight_seen = b_weight_look_q;
    if (same_col && prev_first_pass_q && b_weight_look_q != '1) begin
      weight_seen = b_weight_look_q + CWT_W'(1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= c_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (c_fire) begin
      prev_col_q        <= b_edge_q.col;
      prev_col_ok_q     <= b_col_ok_q;
      prev_layer_end_q  <= layer_end;
      prev_first_pass_q <= c_first_pass;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: table rules
  // ---------------------------------------------------------------------------
  logic [EDGE_CNT_W-1:0] layer_q;
  logic [EDGE_CNT_W-1:0] global_layer_q;
  logic [EDGE_CNT_W-1:0] layers_q;
  logic [EDGE_CNT_W-1:0] rows_q;
  logic [DEG_W-1:0]      row_len_q;
  logic [3:0]            layer_rows_q;
  logic [DEG_W-1:0]      row_len_next;
  logic [3:0]            layer_rows_next;
  logic [EDGE_CNT_W-1:0] rows_next;
  logic [EDGE_CNT_W-1:0] layers_next;

  logic fail_col_q;
  logic fail_coef_q;
  logic fail_row_weight_q;
  logic fail_row_count_q;
  logic fail_layer_q;
  logic fail_shared_q;
  logic edge_fail_col;
  logic edge_fail_coef;
  logic edge_fail_row_weight;
  logic edge_fail_row_count;
  logic edge_fail_layer;
  logic edge_fail_shared;
  logic scan_fail;

  always_comb begin
    row_len_next = (row_len_q == DEG_W'(unsigned'(ROW_DEG_MAX + 1))) ? row_len_q : row_len_q + DEG_W'(1'b1);

    layer_rows_next = layer_rows_q;
    if (b_edge_q.row_last && layer_rows_q != '1) begin
      layer_rows_next = layer_rows_q + 4'd1;
    end

    rows_next   = rows_q + EDGE_CNT_W'(b_edge_q.row_last);
    layers_next = layer_q + EDGE_CNT_W'(layer_end);

    edge_fail_col        = !b_col_ok_q;
    edge_fail_coef       = b_edge_q.coef == '0 || (!gf256 && b_edge_q.coef[7:6] != 2'b00);
    edge_fail_row_weight = b_edge_q.row_last
                        && (row_len_next < DEG_W'(unsigned'(ROW_DEG_MIN)) || row_len_next > DEG_W'(unsigned'(ROW_DEG_MAX)));
    edge_fail_row_count  = b_last_q && (!b_edge_q.row_last || rows_next != EDGE_CNT_W'(mrows));
    edge_fail_layer      = (layer_end && !b_edge_q.row_last)
                        || (layer_end && (layer_rows_next == '0 || layer_rows_next > 4'(unsigned'(NUM_LANES))))
                        || (b_last_q && (!layer_end || layers_next > LAYERS_LIMIT));
    edge_fail_shared     = b_col_ok_q && layer_seen;

    scan_fail = fail_col_q || fail_coef_q || fail_row_weight_q || fail_row_count_q
             || fail_layer_q || fail_shared_q
             || edge_fail_col || edge_fail_coef || edge_fail_row_weight || edge_fail_row_count
             || edge_fail_layer || edge_fail_shared;
  end

  // The first pass ends at the last edge. When the table is sound the stream
  // goes on through four more layers, which recomputes the masks of the first
  // layers against the last ones.
  assign stop = c_fire && (c_first_pass ? b_last_q && scan_fail
                                        : layer_end && global_layer_q == layers_q + EDGE_CNT_W'(unsigned'(DEP_DEPTH - 1)));

  always_ff @(posedge clk) begin
    if (clear) begin
      ext_q             <= 1'b0;
      layer_q           <= '0;
      global_layer_q    <= '0;
      layers_q          <= '0;
      rows_q            <= '0;
      row_len_q         <= '0;
      layer_rows_q      <= '0;
      fail_col_q        <= 1'b0;
      fail_coef_q       <= 1'b0;
      fail_row_weight_q <= 1'b0;
      fail_row_count_q  <= 1'b0;
      fail_layer_q      <= 1'b0;
      fail_shared_q     <= 1'b0;
    end else if (c_fire) begin
      if (c_first_pass) begin
        fail_col_q        <= fail_col_q || edge_fail_col;
        fail_coef_q       <= fail_coef_q || edge_fail_coef;
        fail_row_weight_q <= fail_row_weight_q || edge_fail_row_weight;
        fail_row_count_q  <= fail_row_count_q || edge_fail_row_count;
        fail_layer_q      <= fail_layer_q || edge_fail_layer;
        fail_shared_q     <= fail_shared_q || edge_fail_shared;
        row_len_q         <= b_edge_q.row_last ? '0 : row_len_next;
        rows_q            <= rows_next;
        layer_rows_q      <= layer_end ? '0 : layer_rows_next;
        if (b_last_q) begin
          ext_q    <= 1'b1;
          layers_q <= layers_next;
        end
      end

      if (layer_end) begin
        global_layer_q <= global_layer_q + EDGE_CNT_W'(1'b1);
      end
      if (b_last_q) begin
        layer_q <= '0;
      end else if (layer_end) begin
        layer_q <= layer_q + EDGE_CNT_W'(1'b1);
      end
    end
  end

  assign fail_col        = fail_col_q;
  assign fail_coef       = fail_coef_q;
  assign fail_row_weight = fail_row_weight_q;
  assign fail_row_count  = fail_row_count_q;
  assign fail_layer      = fail_layer_q;
  assign fail_shared     = fail_shared_q;
  assign layers          = layers_q;

  // ---------------------------------------------------------------------------
  // Stage C: bitmaps and weights
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (clear || seen_clear) begin
      layer_cols_q <= '0;
    end else if (seen_set) begin
      layer_cols_q[seen_col] <= 1'b1;
    end else if (c_fire) begin
      if (layer_end) begin
        layer_cols_q <= '0;
      end else if (b_col_ok_q) begin
        layer_cols_q[c_col] <= 1'b1;
      end
    end

    if (clear) begin
      history_q <= '0;
    end else if (c_fire && layer_end) begin
      for (int d = DEP_DEPTH - 1; d > 0; d--) begin
        history_q[d] <= history_q[d-1];
      end
      history_q[0] <= layer_cols_q;
      if (b_col_ok_q) begin
        history_q[0][c_col] <= 1'b1;
      end
    end

    if (clear) begin
      weight_q <= '0;
    end else if (c_fire && c_first_pass && b_col_ok_q && weight_seen != '1) begin
      weight_q[c_col] <= weight_seen + CWT_W'(1'b1);
    end
  end

  assign seen = layer_cols_q[seen_col];

  assign first_write = c_fire && c_first_pass && b_col_ok_q && weight_seen == '0;
  assign first_col   = c_col;
  assign first_index = b_index_q;

  // ---------------------------------------------------------------------------
  // Stage C: hazard masks
  // ---------------------------------------------------------------------------
  // Masks of the first pass fill a word of 64 layers, which is written in the
  // cycle after its last layer ends. The extension keeps the recomputed masks
  // of layers 0 to 3, counting only layers at least four behind the start.
  logic [DEP_DEPTH-1:0]  hit_q;
  logic [DEP_DEPTH-1:0]  hit_next;
  logic [MASKS_PER_WORD-1:0][DEP_DEPTH-1:0] mask_word_q;
  logic                  mask_write_q;
  logic [2:0]            mask_index_q;
  logic                  mask_done;
  logic [DEP_DEPTH-1:0][DEP_DEPTH-1:0]      head_mask_q;

  assign hit_next  = hit_q | (b_col_ok_q ? history_seen : '0);
  assign mask_done = c_fire && c_first_pass && layer_end && (&layer_q[MASK_WORD_W-1:0] || b_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_write_q <= 1'b0;
    end else begin
      mask_write_q <= mask_done;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      hit_q       <= '0;
      mask_word_q <= '0;
      head_mask_q <= '0;
    end else begin
      if (c_fire) begin
        hit_q <= layer_end ? '0 : hit_next;
      end

      if (mask_write_q) begin
        mask_word_q <= '0;
      end
      if (c_fire && c_first_pass && layer_end) begin
        mask_word_q[layer_q[MASK_WORD_W-1:0]] <= hit_next;
      end

      if (c_fire && !c_first_pass && layer_end && global_layer_q >= EDGE_CNT_W'(unsigned'(DEP_DEPTH))) begin
        head_mask_q[layer_q[$clog2(DEP_DEPTH)-1:0]] <= hit_next;
      end
    end

    if (mask_done) begin
      mask_index_q <= layer_q[MASK_WORD_W+$clog2(ETAB_MASK_WORDS)-1:MASK_WORD_W];
    end
  end

  assign mask_write = mask_write_q;
  assign mask_index = mask_index_q;
  assign mask_word  = spb_etab_word_t'(mask_word_q);
  assign head_mask  = (DEP_DEPTH * DEP_DEPTH)'(head_mask_q);

  // ---------------------------------------------------------------------------
  // Pivots
  // ---------------------------------------------------------------------------
  // A row's pivot is its largest parity column. Stage D looks the pivot up
  // and stage E marks it. The look-up misses a mark only when two rows end in
  // back-to-back cycles, which takes a row of one edge, and such a table
  // already fails ROW_WEIGHT.
  logic                  row_parity_q;
  logic [PIVOT_W-1:0]    row_pivot_q;
  logic                  row_take;
  logic                  d_valid_q;
  logic                  d_has_q;
  logic [PIVOT_W-1:0]    d_pivot_q;
  logic                  e_valid_q;
  logic                  e_has_q;
  logic [PIVOT_W-1:0]    e_pivot_q;
  logic                  e_look_q;
  logic                  fail_pivot_q;

  assign row_take = b_col_ok_q && b_parity_q && (!row_parity_q || b_pivot_q > row_pivot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_fire && c_first_pass && b_edge_q.row_last;
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      row_parity_q <= 1'b0;
    end else if (c_fire && c_first_pass) begin
      if (b_edge_q.row_last) begin
        row_parity_q <= 1'b0;
        d_has_q      <= row_parity_q || (b_col_ok_q && b_parity_q);
        d_pivot_q    <= row_take ? b_pivot_q : row_pivot_q;
      end else begin
        row_parity_q <= row_parity_q || (b_col_ok_q && b_parity_q);
        if (row_take) begin
          row_pivot_q <= b_pivot_q;
        end
      end
    end

    if (d_valid_q) begin
      e_has_q   <= d_has_q;
      e_pivot_q <= d_pivot_q;
      e_look_q  <= pivot_taken_q[d_pivot_q];
    end

    if (clear) begin
      pivot_taken_q <= '0;
    end else if (e_valid_q && e_has_q) begin
      pivot_taken_q[e_pivot_q] <= 1'b1;
    end

    if (clear) begin
      fail_pivot_q <= 1'b0;
    end else if (e_valid_q && (!e_has_q || e_look_q)) begin
      fail_pivot_q <= 1'b1;
    end
  end

  assign fail_pivot = fail_pivot_q;


  // ---------------------------------------------------------------------------
  // Column weight words
  // ---------------------------------------------------------------------------
  // Weight minus one for the columns below N, zero above.
  logic [CWT_PER_WORD-1:0][CWT_W-1:0] fill_weights;

  always_comb begin
    fill_weights = '0;
    for (int w = 0; w < ETAB_CWT_WORDS; w++) begin
      if (fill_index == 3'(unsigned'(w))) begin
        for (int j = 0; j < CWT_PER_WORD; j++) begin
          if (w * CWT_PER_WORD + j < N_MAX) begin
            fill_weights[j] = weight_q[w*CWT_PER_WORD+j];
          end
        end
      end
    end

    fill_word = '0;
    fill_bad  = 1'b0;
    for (int j = 0; j < CWT_PER_WORD; j++) begin
      if (fill_cols > (COL_W + 1)'(unsigned'(j))) begin
        fill_word[2*j+:2] = 2'(fill_weights[j] - CWT_W'(1'b1));
        if (fill_weights[j] == '0 || fill_weights[j] > CWT_W'(unsigned'(COL_DEG_MAX))) begin
          fill_bad = 1'b1;
        end
      end
    end
  end

endmodule
