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
  input  logic             clear,
  input  logic             run,
  input  logic             gf256,
  input  logic [COL_W-1:0] n,
  input  logic [COL_W-1:0] k,
  input  logic [ROW_W-1:0] mrows,
  output logic             ready,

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

  // Column weight words, in order after fill_start
  input  logic           fill_start,
  output logic           fill_valid,
  output spb_etab_word_t fill_word,
  output logic           fill_bad
);

  localparam int PIVOT_W = $clog2(M_MAX);
  localparam int MASK_WORD_W = $clog2(MASKS_PER_WORD);
  localparam int CWT_INDEX_W = $clog2(CWT_PER_WORD);
  localparam int FILL_COLS = ETAB_CWT_WORDS * CWT_PER_WORD;
  localparam int FILL_COL_W = $clog2(FILL_COLS);

  // Entry bits written by software
  typedef struct packed {
    logic              layer_last;
    logic              row_last;
    logic [SYM_W-1:0]  coef;
    logic [COL_W-1:0]  col;
  } entry_t;

  // Column record: the layer of the last edge, the four layers before that
  // one in which the column has an edge (bit d for distance d + 1), and the
  // weight counted in the first pass. Weight zero marks an unseen column.
  typedef struct packed {
    logic [EDGE_CNT_W-1:0] layer;
    logic [DEP_DEPTH-1:0]  marks;
    logic [CWT_W-1:0]      weight;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  localparam logic [EDGE_CNT_W-1:0] LAYERS_LIMIT = EDGE_CNT_W'(unsigned'(L_MAX));

  // ---------------------------------------------------------------------------
  // Column and pivot RAMs
  // ---------------------------------------------------------------------------
  logic                  rec_rd_req;
  logic [COL_AW-1:0]     rec_rd_addr;
  record_t               rec_rd_data;
  logic                  rec_wr_req;
  logic [COL_AW-1:0]     rec_wr_addr;
  record_t               rec_wr_data;
  logic                  pivot_rd_req;
  logic [PIVOT_W-1:0]    pivot_rd_addr;
  logic                  pivot_rd_data;
  logic                  pivot_wr_req;
  logic [PIVOT_W-1:0]    pivot_wr_addr;
  logic                  pivot_wr_data;

  spb_ram_1r1w #(
    .DEPTH(N_MAX),
    .WIDTH(RECORD_W)
  ) u_record_ram (
    .clk    (clk),
    .rd_req (rec_rd_req),
    .rd_addr(rec_rd_addr),
    .rd_data(rec_rd_data),
    .wr_req (rec_wr_req),
    .wr_addr(rec_wr_addr),
    .wr_data(rec_wr_data)
  );

  spb_ram_1r1w #(
    .DEPTH(M_MAX),
    .WIDTH(1)
  ) u_pivot_ram (
    .clk    (clk),
    .rd_req (pivot_rd_req),
    .rd_addr(pivot_rd_addr),
    .rd_data(pivot_rd_data),
    .wr_req (pivot_wr_req),
    .wr_addr(pivot_wr_addr),
    .wr_data(pivot_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------
  // Every column record below N and every pivot mark is zeroed, one address
  // a cycle, before the edges start.
  logic              sweep_active_q;
  logic [COL_AW-1:0] sweep_col_q;
  logic              sweep_last;

  assign sweep_last = {1'b0, sweep_col_q} >= (COL_AW + 1)'(n) - (COL_AW + 1)'(1'b1)
                   || sweep_col_q == COL_AW'(unsigned'(N_MAX - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
    end else if (clear) begin
      sweep_active_q <= 1'b1;
    end else if (sweep_last) begin
      sweep_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sweep_col_q <= '0;
    end else if (sweep_active_q) begin
      sweep_col_q <= sweep_col_q + COL_AW'(1'b1);
    end
  end

  assign ready = !sweep_active_q && !clear;

  // ---------------------------------------------------------------------------
  // Stage A: entry fields
  // ---------------------------------------------------------------------------
  // The column record is read in the cycle the edge arrives.
  logic                  a_valid_q;
  entry_t                a_edge_q;
  logic [EDGE_W-1:0]     a_index_q;
  logic                  a_last_q;
  logic                  a_col_ok_q;
  logic                  a_parity_q;
  logic [PIVOT_W-1:0]    a_pivot_q;
  logic [COL_AW-1:0]     edge_col;

  assign edge_col = (edge_in[COL_W-1:0] < COL_W'(unsigned'(N_MAX))) ? edge_in[COL_AW-1:0] : '0;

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
  // Stage B: column record
  // ---------------------------------------------------------------------------
  logic                  b_valid_q;
  entry_t                b_edge_q;
  logic [EDGE_W-1:0]     b_index_q;
  logic                  b_last_q;
  logic                  b_col_ok_q;
  logic                  b_parity_q;
  logic [PIVOT_W-1:0]    b_pivot_q;
  record_t               b_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q && run;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_edge_q   <= a_edge_q;
      b_index_q  <= a_index_q;
      b_last_q   <= a_last_q;
      b_col_ok_q <= a_col_ok_q;
      b_parity_q <= a_parity_q;
      b_pivot_q  <= a_pivot_q;
      b_record_q <= rec_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: forwarding
  // ---------------------------------------------------------------------------
  // The record read two cycles ago misses the writes of the last two cycles,
  // so those writes are kept and the newer one wins.
  logic                  c_fire;
  logic                  c_first_pass;
  logic [COL_AW-1:0]     c_col;
  logic                  c_write;
  logic                  layer_end;
  logic                  ext_q;
  logic [EDGE_CNT_W-1:0] global_layer_q;
  logic                  near_valid_q;
  logic [COL_AW-1:0]     near_col_q;
  record_t               near_record_q;
  logic                  far_valid_q;
  logic [COL_AW-1:0]     far_col_q;
  record_t               far_record_q;
  record_t               record;
  logic [EDGE_CNT_W-1:0] distance;
  logic                  seen_any;
  logic                  layer_seen;
  logic [DEP_DEPTH-1:0]  history_seen;
  logic [CWT_W-1:0]      weight_seen;

  assign c_fire       = b_valid_q && run;
  assign c_first_pass = !ext_q;
  assign c_col        = b_edge_q.col[COL_AW-1:0];
  assign c_write      = c_fire && b_col_ok_q;
  assign layer_end    = b_edge_q.layer_last;

  always_comb begin
    if (near_valid_q && near_col_q == c_col) begin
      record = near_record_q;
    end else if (far_valid_q && far_col_q == c_col) begin
      record = far_record_q;
    end else begin
      record = b_record_q;
    end

    seen_any    = record.weight != '0;
    distance    = global_layer_q - record.layer;
    weight_seen = record.weight;
    layer_seen  = seen_any && distance == '0;

    // Layer g - d - 1 holds the column when it is the record's layer or one
    // of the layers marked before it
    for (int d = 0; d < DEP_DEPTH; d++) begin
      history_seen[d] = 1'b0;
      for (int back = 0; back <= d + 1; back++) begin
        if (distance == EDGE_CNT_W'(unsigned'(back))) begin
          history_seen[d] = (back == d + 1) ? 1'b1 : record.marks[d-back];
        end
      end
      history_seen[d] = history_seen[d] && seen_any;
    end
  end

  // Record written by the edge, or zero by the clear sweep
  always_comb begin
    rec_wr_data = '0;
    if (!sweep_active_q) begin
      rec_wr_data.layer  = global_layer_q;
      rec_wr_data.marks  = history_seen;
      rec_wr_data.weight = weight_seen;
      if (c_first_pass && weight_seen != '1) begin
        rec_wr_data.weight = weight_seen + CWT_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_valid_q <= 1'b0;
      far_valid_q  <= 1'b0;
    end else begin
      near_valid_q <= c_write;
      far_valid_q  <= near_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_write) begin
      near_col_q    <= c_col;
      near_record_q <= rec_wr_data;
    end
    if (near_valid_q) begin
      far_col_q    <= near_col_q;
      far_record_q <= near_record_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: table rules
  // ---------------------------------------------------------------------------
  logic [EDGE_CNT_W-1:0] layer_q;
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
  // A row's pivot is its largest parity column. Stage D reads its mark, stage
  // E registers the mark and sets its own, and stage F judges. A read of the
  // mark set in the same cycle is dropped and misses it. That takes two rows
  // ending in back-to-back cycles, so a row of one edge, and such a table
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
  logic                  f_valid_q;
  logic                  f_has_q;
  logic                  f_look_q;
  logic                  fail_pivot_q;

  assign row_take = b_col_ok_q && b_parity_q && (!row_parity_q || b_pivot_q > row_pivot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_fire && c_first_pass && b_edge_q.row_last;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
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
    end

    if (e_valid_q) begin
      f_has_q  <= e_has_q;
      f_look_q <= pivot_rd_data;
    end

    if (clear) begin
      fail_pivot_q <= 1'b0;
    end else if (f_valid_q && (!f_has_q || f_look_q)) begin
      fail_pivot_q <= 1'b1;
    end
  end

  assign fail_pivot = fail_pivot_q;

  // ---------------------------------------------------------------------------
  // Column weight words
  // ---------------------------------------------------------------------------
  // The records are read in column order. Each word holds weight minus one for
  // the columns below N and zero above, shifted in from the top.
  logic                     fill_active_q;
  logic [FILL_COL_W-1:0]    fill_col_q;
  logic                     fill_in;
  logic                     fill_read_valid_q;
  logic                     fill_read_in_q;
  logic                     fill_read_end_q;
  logic                     fill_pack_valid_q;
  logic                     fill_pack_in_q;
  logic                     fill_pack_end_q;
  logic [CWT_W-1:0]         fill_weight_q;
  spb_etab_word_t           fill_word_q;
  logic                     fill_valid_q;
  logic                     fill_bad_q;

  assign fill_in = {1'b0, fill_col_q} < (FILL_COL_W + 1)'(n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q     <= 1'b0;
      fill_read_valid_q <= 1'b0;
      fill_pack_valid_q <= 1'b0;
      fill_valid_q      <= 1'b0;
    end else begin
      if (fill_start) begin
        fill_active_q <= 1'b1;
      end else if (fill_col_q == FILL_COL_W'(unsigned'(FILL_COLS - 1))) begin
        fill_active_q <= 1'b0;
      end
      fill_read_valid_q <= fill_active_q;
      fill_pack_valid_q <= fill_read_valid_q;
      fill_valid_q      <= fill_pack_valid_q && fill_pack_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      fill_col_q <= '0;
    end else if (fill_active_q) begin
      fill_col_q <= fill_col_q + FILL_COL_W'(1'b1);
    end

    if (fill_active_q) begin
      fill_read_in_q  <= fill_in;
      fill_read_end_q <= &fill_col_q[CWT_INDEX_W-1:0];
    end

    if (fill_read_valid_q) begin
      fill_pack_in_q  <= fill_read_in_q;
      fill_pack_end_q <= fill_read_end_q;
      fill_weight_q   <= fill_read_in_q ? rec_rd_data.weight : '0;
    end

    if (fill_pack_valid_q) begin
      fill_word_q <= {fill_pack_in_q ? 2'(fill_weight_q - CWT_W'(1'b1)) : 2'b00, fill_word_q[ETAB_WORD_W-1:2]};
    end

    if (clear) begin
      fill_bad_q <= 1'b0;
    end else if (fill_pack_valid_q && fill_pack_in_q
                 && (fill_weight_q == '0 || fill_weight_q > CWT_W'(unsigned'(COL_DEG_MAX)))) begin
      fill_bad_q <= 1'b1;
    end
  end

  assign fill_valid = fill_valid_q;
  assign fill_word  = fill_word_q;
  assign fill_bad   = fill_bad_q;

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  // An edge read of the column written in the same cycle is dropped, since its
  // data would be undefined and forwarding replaces it anyway.
  always_comb begin
    rec_wr_req  = sweep_active_q || c_write;
    rec_wr_addr = sweep_active_q ? sweep_col_q : c_col;

    if (fill_active_q) begin
      rec_rd_req  = fill_in;
      rec_rd_addr = fill_col_q;
    end else begin
      rec_rd_req  = edge_valid && !(c_write && c_col == edge_col);
      rec_rd_addr = edge_col;
    end

    pivot_rd_req  = d_valid_q && !(e_valid_q && e_has_q && e_pivot_q == d_pivot_q);
    pivot_rd_addr = d_pivot_q;
    pivot_wr_req  = (sweep_active_q && sweep_col_q < COL_AW'(unsigned'(M_MAX))) || (e_valid_q && e_has_q);
    pivot_wr_addr = sweep_active_q ? PIVOT_W'(sweep_col_q) : e_pivot_q;
    pivot_wr_data = !sweep_active_q;
  end

endmodule
