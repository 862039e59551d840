// =============================================================================
// spb_rate_rec_checker.sv : assertions of rate recovery
// =============================================================================

module spb_rate_rec_checker
  import spb_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                job_valid,
  input logic                                job_ready,
  input logic [        COL_W-1:0]            job_n,
  input logic [    FIELD_M_W-1:0]            job_m,
  input logic [        COL_W-1:0]            job_k,
  input logic [        COL_W-1:0]            job_punct,
  input logic [    LLR_CNT_W-1:0]            job_llrs,
  input logic                                job_new_data,
  input logic                                job_erase,
  input logic                                tx_valid,
  input logic                                tx_ready,
  input logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] tx_data,
  input logic                                tx_last,
  input logic                                old_valid,
  input logic                                old_ready,
  input logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] old_data,
  input logic                                llr_valid,
  input logic                                llr_ready,
  input logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input logic                                llr_last,
  input logic                                wb_valid,
  input logic                                wb_ready,
  input logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] wb_data,
  input logic                                wb_last,
  input logic                                done_valid,
  input logic                                done_ready,
  input logic                                done_length_error
);

  // ---------------------------------------------------------------------------
  // Beats per job on each output
  // ---------------------------------------------------------------------------
  int llr_jobs [$];
  int wb_jobs [$];
  bit wb_combine [$];
  int llr_beat_q;
  int wb_beat_q;
  int llr_expect;
  int wb_expect;
  int finished_q;
  int reported_q;

  function automatic int beats_of(logic [COL_W-1:0] n, logic [FIELD_M_W-1:0] m);
    return (int'(n) * int'(m) + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_jobs.delete();
      wb_jobs.delete();
      wb_combine.delete();
      llr_beat_q   <= 0;
      wb_beat_q    <= 0;
      finished_q   <= 0;
      reported_q   <= 0;
    end else begin
      if (llr_valid && llr_ready) begin
        llr_beat_q <= llr_last ? 0 : llr_beat_q + 1;
        if (llr_last) begin
          void'(llr_jobs.pop_front());
          finished_q <= finished_q + 1;
        end
      end
      if (wb_valid && wb_ready) begin
        wb_beat_q <= wb_last ? 0 : wb_beat_q + 1;
        if (wb_last) begin
          void'(wb_jobs.pop_front());
          void'(wb_combine.pop_front());
        end
      end
      if (job_valid && job_ready) begin
        llr_jobs.push_back(beats_of(job_n, job_m));
        wb_jobs.push_back(beats_of(job_n, job_m));
        wb_combine.push_back(!job_new_data && !job_erase);
      end
      if (done_valid && done_ready) begin
        reported_q <= reported_q + 1;
      end
    end
  end

  always_comb begin
    llr_expect = llr_jobs.size() != 0 ? llr_jobs[0] : -1;
    wb_expect  = wb_jobs.size() != 0 ? wb_jobs[0] : -1;
  end

  // A combined LLR at the limit of -127 to 127
  function automatic bit at_limit(logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat);
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      if (beat[j] == 8'h7F || beat[j] == 8'h81) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic wb_combining;

  always_comb begin
    wb_combining = wb_combine.size() != 0 && wb_combine[0];
  end

  function automatic bit in_range(logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat);
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      if (beat[j] == 8'h80) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid && $stable(
      job_n
  ) && $stable(
      job_m
  ) && $stable(
      job_k
  ) && $stable(
      job_punct
  ) && $stable(
      job_llrs
  ) && $stable(
      job_new_data
  ) && $stable(
      job_erase
  ));

  a_job_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid |-> (job_m == 4'd6 || job_m == 4'd8) && job_k < job_n && job_punct < job_n - job_k
                  && int'(job_n) * int'(job_m) <= CODE_BITS_MAX);

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ) && $stable(
      tx_last
  ));

  a_old_hold :
  assert property (@(posedge clk) disable iff (!rst_n) old_valid && !old_ready |=> old_valid && $stable(old_data));

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_data
  ) && $stable(
      llr_last
  ));

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_data
  ) && $stable(
      wb_last
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
      done_length_error
  ));

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid |-> llr_expect > 0 && llr_last == (llr_beat_q == llr_expect - 1));

  a_wb_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> wb_expect > 0 && wb_last == (wb_beat_q == wb_expect - 1));

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> in_range(llr_data));

  a_same_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && wb_valid |-> llr_data == wb_data && llr_last == wb_last);

  a_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> reported_q < finished_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_job_new_data :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && job_new_data);

  c_job_combine :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && !job_new_data && !job_erase);

  c_job_erased :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && !job_new_data && job_erase);

  c_old_read :
  cover property (@(posedge clk) disable iff (!rst_n) old_valid && old_ready);

  c_job_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready);

  c_tx_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready);

  c_old_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) old_valid && !old_ready);

  c_llr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready);

  c_wb_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_ready);

  c_length_error :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_ready && done_length_error);

  // Corner cases
  c_max_punct_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && (job_new_data || job_erase) && job_punct == job_n - job_k - 1'b1);

  c_combine_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_ready && wb_combining && at_limit(wb_data));

endmodule
