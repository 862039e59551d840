// =============================================================================
// m017_rate_rec.sv : rate recovery miter for mutant M017
// =============================================================================

// The original and the mutant share every input and their first state. Until
// the first job after a reset the mutant's setup step is 3 where the original
// has 0, and the products that step 0 refreshes may then differ. Nothing reads
// them before the job's own step 0 has run in both.
module m017_rate_rec
  import spb_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                job_valid,
  input  logic [COL_W-1:0]                    job_n,
  input  logic [FIELD_M_W-1:0]                job_m,
  input  logic [COL_W-1:0]                    job_k,
  input  logic [COL_W-1:0]                    job_punct,
  input  logic [LLR_CNT_W-1:0]                job_llrs,
  input  logic                                job_new_data,
  input  logic                                job_erase,
  input  logic                                tx_valid,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] tx_data,
  input  logic                                tx_last,
  input  logic                                old_valid,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] old_data,
  input  logic                                llr_ready,
  input  logic                                wb_ready,
  input  logic                                done_ready
);

  typedef struct packed {
    logic                                job_ready;
    logic                                tx_ready;
    logic                                old_ready;
    logic                                llr_valid;
    logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data;
    logic                                llr_last;
    logic                                wb_valid;
    logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] wb_data;
    logic                                wb_last;
    logic                                done_valid;
    logic                                done_length_error;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  spb_rate_rec u_gold (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (gold.job_ready),
    .job_n             (job_n),
    .job_m             (job_m),
    .job_k             (job_k),
    .job_punct         (job_punct),
    .job_llrs          (job_llrs),
    .job_new_data      (job_new_data),
    .job_erase         (job_erase),
    .tx_valid          (tx_valid),
    .tx_ready          (gold.tx_ready),
    .tx_data           (tx_data),
    .tx_last           (tx_last),
    .old_valid         (old_valid),
    .old_ready         (gold.old_ready),
    .old_data          (old_data),
    .llr_valid         (gold.llr_valid),
    .llr_ready         (llr_ready),
    .llr_data          (gold.llr_data),
    .llr_last          (gold.llr_last),
    .wb_valid          (gold.wb_valid),
    .wb_ready          (wb_ready),
    .wb_data           (gold.wb_data),
    .wb_last           (gold.wb_last),
    .done_valid        (gold.done_valid),
    .done_ready        (done_ready),
    .done_length_error (gold.done_length_error)
  );

  spb_rate_rec_mutant u_mut (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (mutant.job_ready),
    .job_n             (job_n),
    .job_m             (job_m),
    .job_k             (job_k),
    .job_punct         (job_punct),
    .job_llrs          (job_llrs),
    .job_new_data      (job_new_data),
    .job_erase         (job_erase),
    .tx_valid          (tx_valid),
    .tx_ready          (mutant.tx_ready),
    .tx_data           (tx_data),
    .tx_last           (tx_last),
    .old_valid         (old_valid),
    .old_ready         (mutant.old_ready),
    .old_data          (old_data),
    .llr_valid         (mutant.llr_valid),
    .llr_ready         (llr_ready),
    .llr_data          (mutant.llr_data),
    .llr_last          (mutant.llr_last),
    .wb_valid          (mutant.wb_valid),
    .wb_ready          (wb_ready),
    .wb_data           (mutant.wb_data),
    .wb_last           (mutant.wb_last),
    .done_valid        (mutant.done_valid),
    .done_ready        (done_ready),
    .done_length_error (mutant.done_length_error)
  );

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic idle_since_reset;
  logic idle_since_reset_q;

  always_ff @(posedge clk) begin
    first_q            <= 1'b0;
    idle_since_reset_q <= idle_since_reset;
  end

  `define SAME(name) (u_gold.name == u_mut.name)

  logic setup_same;
  logic products_same;
  logic sequencer_same;
  logic stages_same;

  assign setup_same     = `SAME(setup_valid_q) && `SAME(setup_gf256_q) && `SAME(setup_n_q) && `SAME(setup_k_q)
                       && `SAME(setup_punct_q) && `SAME(setup_llrs_q) && `SAME(setup_use_old_q)
                       && `SAME(setup_gap_end_q) && `SAME(setup_expect_q);
  assign products_same  = `SAME(setup_info_q) && `SAME(setup_punct_bits_q) && `SAME(setup_code_q);
  assign sequencer_same = `SAME(seq_active_q) && `SAME(seq_beat_q) && `SAME(seq_shifted_q)
                       && `SAME(seq_gap_beat_q) && `SAME(seq_gap_byte_q) && `SAME(seq_end_beat_q)
                       && `SAME(seq_end_byte_q) && `SAME(seq_shift_q) && `SAME(seq_final_beat_q)
                       && `SAME(seq_tail_q) && `SAME(seq_tx_final_q) && `SAME(seq_length_error_q)
                       && `SAME(seq_use_old_q);
  assign stages_same    = `SAME(a0_valid_q) && `SAME(a0_pre_q) && `SAME(a0_post_q) && `SAME(a0_keep_q)
                       && `SAME(a0_need_q) && `SAME(a0_need_idx_q) && `SAME(a0_final_q) && `SAME(a0_shift_q)
                       && `SAME(a0_use_old_q) && `SAME(a0_tx_final_q) && `SAME(a0_length_error_q)
                       && `SAME(window_prev_q) && `SAME(window_cur_q) && `SAME(consumed_q)
                       && `SAME(ended_q) && `SAME(early_q) && `SAME(late_q)
                       && `SAME(a1_valid_q) && `SAME(a1_pre_q) && `SAME(a1_post_q) && `SAME(a1_keep_q)
                       && `SAME(a1_prev_q) && `SAME(a1_cur_q) && `SAME(a1_shift_q) && `SAME(a1_use_old_q)
                       && `SAME(a1_final_q) && `SAME(a1_length_error_q)
                       && `SAME(a2_valid_q) && `SAME(a2_data_q) && `SAME(a2_keep_q) && `SAME(a2_use_old_q)
                       && `SAME(a2_final_q) && `SAME(a2_length_error_q)
                       && `SAME(out_valid_q) && `SAME(out_llr_sent_q) && `SAME(out_wb_sent_q)
                       && `SAME(out_data_q) && `SAME(out_final_q) && `SAME(out_length_error_q)
                       && `SAME(done_valid) && `SAME(done_length_error);

  // No job taken since the last reset
  assign idle_since_reset = u_gold.setup_step_q == 2'd0 && u_mut.setup_step_q == 2'd3 && !u_gold.setup_valid_q;

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (setup_same && products_same && sequencer_same && stages_same);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and lemmas
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold == mutant);
    assert (setup_same);
    assert (sequencer_same);
    assert (stages_same);
    assert (`SAME(setup_step_q) || idle_since_reset);
    assert (products_same || idle_since_reset || (!first_q && idle_since_reset_q));
    if (!first_q && idle_since_reset_q && !idle_since_reset) begin
      assert (u_gold.setup_valid_q && u_gold.setup_step_q == 2'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb begin
    cover (!first_q && idle_since_reset_q && !idle_since_reset);
    cover (gold.llr_valid && llr_ready && gold.llr_last && u_gold.out_length_error_q == 1'b0);
  end

  `undef SAME

endmodule
