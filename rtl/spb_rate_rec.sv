// =============================================================================
// spb_rate_rec.sv : depuncturing and HARQ combining
// =============================================================================

// Bytes after the punctured gap sit P.m bytes later than in the transmitted
// stream, so one byte select, fixed for the job, over the current and the
// previous transmitted beat places them at any alignment. Every job gives
// exactly ceil(N.m / 8) beats on both outputs, whatever its length error.
module spb_rate_rec
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic                 job_valid,
  output logic                 job_ready,
  input  logic [    COL_W-1:0] job_n,
  input  logic [FIELD_M_W-1:0] job_m,
  input  logic [    COL_W-1:0] job_k,
  input  logic [    COL_W-1:0] job_punct,
  input  logic [LLR_CNT_W-1:0] job_llrs,
  input  logic                 job_new_data,
  input  logic                 job_erase,

  // Transmitted LLRs
  input  logic                                tx_valid,
  output logic                                tx_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] tx_data,
  input  logic                                tx_last,

  // Stored HARQ buffer
  input  logic                                old_valid,
  output logic                                old_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] old_data,

  // Combined LLRs to the symbol former
  output logic                                llr_valid,
  input  logic                                llr_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  output logic                                llr_last,

  // Combined LLRs to the HARQ buffer
  output logic                                wb_valid,
  input  logic                                wb_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] wb_data,
  output logic                                wb_last,

  // Job done
  output logic done_valid,
  input  logic done_ready,
  output logic done_length_error
);

  localparam int BYTE_W = $clog2(LLRS_PER_BEAT);
  localparam int BEAT_W = LLR_CNT_W - BYTE_W;
  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = 4'd8;

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat_t;
  typedef logic [LLRS_PER_BEAT-1:0] mask_t;
  typedef logic [LLR_CNT_W-1:0] count_t;
  typedef logic [BEAT_W-1:0] beat_idx_t;

  function automatic count_t times_m(logic [COL_W-1:0] symbols, logic gf256);
    count_t wide;
    wide = count_t'(symbols);
    return gf256 ? (wide << 3) : (wide << 2) + (wide << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Job setup
  // ---------------------------------------------------------------------------
  logic                   setup_valid_q;
  logic [1:0]             setup_step_q;
  logic                   setup_gf256_q;
  logic [COL_W-1:0]       setup_n_q;
  logic [COL_W-1:0]       setup_k_q;
  logic [COL_W-1:0]       setup_punct_q;
  count_t                 setup_llrs_q;
  logic                   setup_use_old_q;
  count_t                 setup_info_q;       // K.m
  count_t                 setup_punct_bits_q; // P.m
  count_t                 setup_code_q;       // N.m
  count_t                 setup_gap_end_q;    // (K + P).m
  count_t                 setup_expect_q;     // (N - P).m
  logic                   setup_ready;
  logic                   setup_take;

  assign job_ready   = !setup_valid_q;
  assign setup_ready = setup_valid_q && setup_step_q == 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= 1'b0;
      setup_step_q  <= '0;
    end else if (job_valid && job_ready) begin
      setup_valid_q <= 1'b1;
      setup_step_q  <= '0;
    end else if (setup_take) begin
      setup_valid_q <= 1'b0;
    end else if (setup_valid_q && setup_step_q != 2'd2) begin
      setup_step_q <= setup_step_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      setup_gf256_q   <= job_m == FIELD_GF256;
      setup_n_q       <= job_n;
      setup_k_q       <= job_k;
      setup_punct_q   <= job_punct;
      setup_llrs_q    <= job_llrs;
      setup_use_old_q <= !job_new_data && !job_erase;
    end
    if (setup_step_q == 2'd0) begin
      setup_info_q       <= times_m(setup_k_q, setup_gf256_q);
      setup_punct_bits_q <= times_m(setup_punct_q, setup_gf256_q);
      setup_code_q       <= times_m(setup_n_q, setup_gf256_q);
    end
    if (setup_step_q == 2'd1) begin
      setup_gap_end_q <= setup_info_q + setup_punct_bits_q;
      setup_expect_q  <= setup_code_q - setup_punct_bits_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sequencer
  // ---------------------------------------------------------------------------
  logic                   seq_active_q;
  beat_idx_t              seq_beat_q;
  logic [BEAT_W:0]        seq_shifted_q;      // beat minus P.m / 8, may be negative
  beat_idx_t              seq_gap_beat_q;
  logic [BYTE_W-1:0]      seq_gap_byte_q;
  beat_idx_t              seq_end_beat_q;
  logic [BYTE_W-1:0]      seq_end_byte_q;
  logic [BYTE_W-1:0]      seq_shift_q;
  beat_idx_t              seq_final_beat_q;
  logic [BYTE_W-1:0]      seq_tail_q;
  beat_idx_t              seq_tx_final_q;
  logic                   seq_length_error_q;
  logic                   seq_use_old_q;

  logic                   a0_valid_q;
  logic                   a0_free;
  logic                   a0_load;
  logic                   seq_final;

  assign seq_final  = seq_beat_q == seq_final_beat_q;
  assign a0_load    = seq_active_q && a0_free;
  assign setup_take = setup_ready && (!seq_active_q || (a0_load && seq_final));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
    end else if (setup_take) begin
      seq_active_q <= 1'b1;
    end else if (a0_load && seq_final) begin
      seq_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_take) begin
      seq_beat_q         <= '0;
      seq_shifted_q      <= -(BEAT_W + 1)'(setup_punct_bits_q[LLR_CNT_W-1:BYTE_W]);
      seq_gap_beat_q     <= setup_info_q[LLR_CNT_W-1:BYTE_W];
      seq_gap_byte_q     <= setup_info_q[BYTE_W-1:0];
      seq_end_beat_q     <= setup_gap_end_q[LLR_CNT_W-1:BYTE_W];
      seq_end_byte_q     <= setup_gap_end_q[BYTE_W-1:0];
      seq_shift_q        <= setup_punct_bits_q[BYTE_W-1:0];
      seq_final_beat_q   <= beat_idx_t'((setup_code_q - count_t'(1)) >> BYTE_W);
      seq_tail_q         <= setup_code_q[BYTE_W-1:0];
      seq_tx_final_q     <= beat_idx_t'((setup_expect_q - count_t'(1)) >> BYTE_W);
      seq_length_error_q <= setup_llrs_q != setup_expect_q;
      seq_use_old_q      <= setup_use_old_q;
    end else if (a0_load) begin
      seq_beat_q    <= seq_beat_q + beat_idx_t'(1);
      seq_shifted_q <= seq_shifted_q + (BEAT_W + 1)'(1'b1);
    end
  end

  // Beat descriptor
  mask_t     seq_pre;
  mask_t     seq_post;
  mask_t     seq_keep;
  logic      seq_any_pre;
  logic      seq_need;
  beat_idx_t seq_need_idx;

  function automatic mask_t below(logic [BYTE_W-1:0] count);
    return mask_t'((9'd1 << count) - 9'd1);
  endfunction

  always_comb begin
    logic before_gap;
    logic at_gap;
    logic after_gap;
    logic at_end;
    before_gap   = seq_beat_q < seq_gap_beat_q;
    at_gap       = seq_beat_q == seq_gap_beat_q;
    after_gap    = seq_beat_q > seq_end_beat_q;
    at_end       = seq_beat_q == seq_end_beat_q;
    seq_pre      = before_gap ? '1 : (at_gap ? below(seq_gap_byte_q) : '0);
    seq_post     = after_gap ? '1 : (at_end ? ~below(seq_end_byte_q) : '0);
    seq_keep     = (!seq_final || seq_tail_q == '0) ? '1 : below(seq_tail_q);
    seq_any_pre  = before_gap || (at_gap && seq_gap_byte_q != '0);
    seq_need     = seq_any_pre || after_gap || at_end;
    seq_need_idx = seq_any_pre ? seq_beat_q : seq_shifted_q[BEAT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 0: beat descriptor
  // ---------------------------------------------------------------------------
  mask_t             a0_pre_q;
  mask_t             a0_post_q;
  mask_t             a0_keep_q;
  logic              a0_need_q;
  beat_idx_t         a0_need_idx_q;
  logic              a0_final_q;
  logic [BYTE_W-1:0] a0_shift_q;
  logic              a0_use_old_q;
  beat_idx_t         a0_tx_final_q;
  logic              a0_length_error_q;
  logic              a1_take;

  assign a0_free = !a0_valid_q || a1_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q <= 1'b0;
    end else if (a0_free) begin
      a0_valid_q <= a0_load;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_load) begin
      a0_pre_q          <= seq_pre;
      a0_post_q         <= seq_post;
      a0_keep_q         <= seq_keep;
      a0_need_q         <= seq_need;
      a0_need_idx_q     <= seq_need_idx;
      a0_final_q        <= seq_final;
      a0_shift_q        <= seq_shift_q;
      a0_use_old_q      <= seq_use_old_q;
      a0_tx_final_q     <= seq_tx_final_q;
      a0_length_error_q <= seq_length_error_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: transmitted beat window
  // ---------------------------------------------------------------------------
  beat_t             window_prev_q;
  beat_t             window_cur_q;
  beat_idx_t         consumed_q;          // beats taken into the window
  logic              ended_q;
  logic              early_q;
  logic              late_q;

  logic              a1_valid_q;
  logic              a1_free;
  logic              need_consume;
  logic              zero_fill;
  logic              real_consume;
  logic              draining;
  logic              step_ok;
  logic              consume_fire;
  logic              tx_fire;
  logic              ended_next;
  logic              early_next;
  logic              late_next;
  beat_t             window_prev_next;
  beat_t             window_cur_next;
  logic              a2_take;

  assign a1_free      = !a1_valid_q || a2_take;
  assign need_consume = a0_need_q && a0_need_idx_q == consumed_q;
  assign zero_fill    = ended_q || consumed_q > a0_tx_final_q;
  assign real_consume = need_consume && !zero_fill;
  assign draining     = a0_final_q && !need_consume && !ended_q;
  assign step_ok      = !real_consume || tx_valid;
  assign consume_fire = a0_valid_q && a1_free && need_consume && step_ok;
  assign tx_ready     = a0_valid_q && ((a1_free && real_consume) || draining);
  assign tx_fire      = tx_valid && tx_ready;
  assign ended_next   = ended_q || (tx_fire && tx_last);
  assign early_next   = early_q || (tx_fire && real_consume && tx_last && consumed_q != a0_tx_final_q);
  assign late_next    = late_q || (tx_fire && real_consume && !tx_last && consumed_q == a0_tx_final_q)
                     || (tx_fire && draining);
  assign a1_take      = a0_valid_q && a1_free && step_ok && (!a0_final_q || ended_next);

  assign window_prev_next = consume_fire ? window_cur_q : window_prev_q;

  always_comb begin
    window_cur_next = window_cur_q;
    if (consume_fire) begin
      window_cur_next = zero_fill ? beat_t'('0) : tx_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_q <= '0;
      ended_q    <= 1'b0;
      early_q    <= 1'b0;
      late_q     <= 1'b0;
    end else if (a1_take && a0_final_q) begin
      consumed_q <= '0;
      ended_q    <= 1'b0;
      early_q    <= 1'b0;
      late_q     <= 1'b0;
    end else begin
      if (consume_fire) begin
        consumed_q <= consumed_q + beat_idx_t'(1);
      end
      ended_q <= ended_next;
      early_q <= early_next;
      late_q  <= late_next;
    end
  end

  always_ff @(posedge clk) begin
    window_prev_q <= window_prev_next;
    window_cur_q  <= window_cur_next;
  end

  mask_t             a1_pre_q;
  mask_t             a1_post_q;
  mask_t             a1_keep_q;
  beat_t             a1_prev_q;
  beat_t             a1_cur_q;
  logic [BYTE_W-1:0] a1_shift_q;
  logic              a1_use_old_q;
  logic              a1_final_q;
  logic              a1_length_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else if (a1_free) begin
      a1_valid_q <= a1_take;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_take) begin
      a1_pre_q          <= a0_pre_q;
      a1_post_q         <= a0_post_q;
      a1_keep_q         <= a0_keep_q;
      a1_prev_q         <= window_prev_next;
      a1_cur_q          <= window_cur_next;
      a1_shift_q        <= a0_shift_q;
      a1_use_old_q      <= a0_use_old_q;
      a1_final_q        <= a0_final_q;
      a1_length_error_q <= a0_length_error_q || early_next || late_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: byte placement
  // ---------------------------------------------------------------------------
  typedef logic [2*LLRS_PER_BEAT-1:0][LLR_W-1:0] window_t;

  window_t window;
  beat_t                                 placed;

  logic              a2_valid_q;
  logic              a2_free;
  beat_t             a2_data_q;
  mask_t             a2_keep_q;
  logic              a2_use_old_q;
  logic              a2_final_q;
  logic              a2_length_error_q;
  logic              a3_take;

  assign window = window_t'({a1_cur_q, a1_prev_q});

  always_comb begin
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      if (a1_pre_q[j]) begin
        placed[j] = a1_cur_q[j];
      end else if (a1_post_q[j]) begin
        placed[j] = window[j+LLRS_PER_BEAT-int'(a1_shift_q)];
      end else begin
        placed[j] = '0;
      end
    end
  end

  assign a2_free = !a2_valid_q || a3_take;
  assign a2_take = a1_valid_q && a2_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q <= 1'b0;
    end else if (a2_free) begin
      a2_valid_q <= a2_take;
    end
  end

  always_ff @(posedge clk) begin
    if (a2_take) begin
      a2_data_q         <= placed;
      a2_keep_q         <= a1_keep_q;
      a2_use_old_q      <= a1_use_old_q;
      a2_final_q        <= a1_final_q;
      a2_length_error_q <= a1_length_error_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: combining
  // ---------------------------------------------------------------------------
  function automatic logic [LLR_W-1:0] read_llr(logic [LLR_W-1:0] llr);
    return (llr == {1'b1, {(LLR_W - 1) {1'b0}}}) ? {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1} : llr;
  endfunction

  function automatic logic [LLR_W-1:0] add_sat(logic [LLR_W-1:0] a, logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > $signed((LLR_W + 1)'(COST_MAX))) begin
      return LLR_W'(COST_MAX);
    end
    if (sum < -$signed((LLR_W + 1)'(COST_MAX))) begin
      return LLR_W'(-COST_MAX);
    end
    return sum[LLR_W-1:0];
  endfunction

  logic  out_valid_q;
  logic  out_llr_sent_q;
  logic  out_wb_sent_q;
  beat_t out_data_q;
  logic  out_final_q;
  logic  out_length_error_q;
  logic  out_free;
  logic  out_complete;
  logic  llr_fire;
  logic  wb_fire;
  beat_t combined;

  assign a3_take   = a2_valid_q && out_free && (!a2_use_old_q || old_valid)
                  && (!a2_final_q || !done_valid);
  assign old_ready = a2_valid_q && a2_use_old_q && out_free && (!a2_final_q || !done_valid);

  always_comb begin
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      combined[j] = !a2_keep_q[j] ? '0 : add_sat(read_llr(a2_data_q[j]), a2_use_old_q ? read_llr(old_data[j]) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Output fork
  // ---------------------------------------------------------------------------
  assign llr_valid    = out_valid_q && !out_llr_sent_q;
  assign wb_valid     = out_valid_q && !out_wb_sent_q;
  assign llr_fire     = llr_valid && llr_ready;
  assign wb_fire      = wb_valid && wb_ready;
  assign out_complete = out_valid_q && (out_llr_sent_q || llr_fire) && (out_wb_sent_q || wb_fire);
  assign out_free     = !out_valid_q || out_complete;
  assign llr_data     = out_data_q;
  assign wb_data      = out_data_q;
  assign llr_last     = out_final_q;
  assign wb_last      = out_final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_llr_sent_q <= 1'b0;
      out_wb_sent_q  <= 1'b0;
      done_valid     <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q    <= a3_take;
        out_llr_sent_q <= 1'b0;
        out_wb_sent_q  <= 1'b0;
      end else begin
        out_llr_sent_q <= out_llr_sent_q || llr_fire;
        out_wb_sent_q  <= out_wb_sent_q || wb_fire;
      end
      if (out_complete && out_final_q) begin
        done_valid <= 1'b1;
      end else if (done_ready) begin
        done_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a3_take) begin
      out_data_q         <= combined;
      out_final_q        <= a2_final_q;
      out_length_error_q <= a2_length_error_q;
    end
    if (out_complete && out_final_q) begin
      done_length_error <= out_length_error_q;
    end
  end

endmodule
