// =============================================================================
// spb_encoder_checker.sv : assertions of the encoder
// =============================================================================

module spb_encoder_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Ports
  input logic                            job_valid,
  input logic                            job_ready,
  input spb_job_t                        job,
  input spb_prof_hdr_t                   job_hdr,
  input spb_prof_derived_t               job_derived,
  input logic                            info_valid,
  input logic                            info_ready,
  input logic              [ AXI_DW-1:0] info_data,
  input logic                            info_last,
  input logic                            et_req_valid,
  input logic                            et_req_ready,
  input logic              [ COPY_W-1:0] et_req_copy,
  input logic              [ETAB_AW-1:0] et_req_addr,
  input logic                            et_rsp_valid,
  input logic                            rel_valid,
  input logic              [ COPY_W-1:0] rel_copy,
  input logic                            cw_valid,
  input logic                            cw_ready,
  input logic              [ AXI_DW-1:0] cw_data,
  input logic                            cw_last,
  input logic                            done_valid,
  input logic                            done_ready,
  input spb_cpl_t                        done_cpl,

  // Scan pass
  input logic             scan_start,
  input logic             scan_done,
  input logic [      1:0] scan_word_count,
  input logic             scan_word_pop,
  input logic [      4:0] scan_par_count,
  input logic             scan_par_pop,
  input logic [      2:0] scan_rowq_count,
  input logic             scan_rowq_push,
  input logic             scan_rowq_pop,
  input logic [DEG_W-1:0] scan_row_parity,

  // Solve pass
  input logic [2:0] solve_colq_count,
  input logic       solve_colq_pop,
  input logic       solve_col_read,
  input logic       solve_loop_valid,
  input logic       solve_loop_first,
  input logic       solve_loop_last_col
);

  localparam int BEAT_BITS = AXI_DW;

  // ---------------------------------------------------------------------------
  // Current job
  // ---------------------------------------------------------------------------
  logic              busy_q;
  logic              refused_q;
  logic [COPY_W-1:0] copy_q;
  int                info_beats_q;
  int                words_q;
  int                cw_beats_q;
  int                info_seen_q;
  int                req_seen_q;
  int                rsp_seen_q;
  int                cw_seen_q;
  int                cols_seen_q;
  int                rows_q;
  logic              rel_seen_q;

  function automatic int bits_of(input logic [COL_W-1:0] symbols, input logic [FIELD_M_W-1:0] m);
    return int'(symbols) * int'(m);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      refused_q    <= 1'b0;
      copy_q       <= '0;
      info_beats_q <= 0;
      words_q      <= 0;
      cw_beats_q   <= 0;
      info_seen_q  <= 0;
      req_seen_q   <= 0;
      rsp_seen_q   <= 0;
      cw_seen_q    <= 0;
      cols_seen_q  <= 0;
      rows_q       <= 0;
      rel_seen_q   <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        busy_q       <= 1'b1;
        refused_q    <= !job.copy_ok || !job_hdr.encodable;
        copy_q       <= job.copy;
        info_beats_q <= (bits_of(job_derived.k, job_hdr.m) + BEAT_BITS - 1) / BEAT_BITS;
        words_q      <= (int'(job_hdr.edges) + EDGES_PER_WORD - 1) / EDGES_PER_WORD;
        cw_beats_q   <= (bits_of(job_hdr.n - job_hdr.punct[job.rv], job_hdr.m) + BEAT_BITS - 1) / BEAT_BITS;
        rows_q       <= int'(job_hdr.mrows);
        info_seen_q  <= 0;
        req_seen_q   <= 0;
        rsp_seen_q   <= 0;
        cw_seen_q    <= 0;
        cols_seen_q  <= 0;
        rel_seen_q   <= 1'b0;
      end else begin
        if (info_valid && info_ready) begin
          info_seen_q <= info_seen_q + 1;
        end
        if (et_req_valid && et_req_ready) begin
          req_seen_q <= req_seen_q + 1;
        end
        if (et_rsp_valid) begin
          rsp_seen_q <= rsp_seen_q + 1;
        end
        if (cw_valid && cw_ready) begin
          cw_seen_q <= cw_seen_q + 1;
        end
        if (solve_loop_valid && solve_loop_first) begin
          cols_seen_q <= cols_seen_q + 1;
        end
        if (rel_valid) begin
          rel_seen_q <= 1'b1;
        end
        if (done_valid && done_ready) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid && $stable(
      job
  ) && $stable(
      job_hdr
  ) && $stable(
      job_derived
  ));

  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n) info_valid && !info_ready |=> info_valid && $stable(
      info_data
  ) && $stable(
      info_last
  ));

  a_et_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) et_req_valid && !et_req_ready |=> et_req_valid && $stable(
      et_req_copy
  ) && $stable(
      et_req_addr
  ));

  a_et_rsp_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) et_req_valid && et_req_ready |-> ##2 et_rsp_valid);

  a_et_rsp_only_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) et_rsp_valid |-> $past(et_req_valid && et_req_ready, 2));

  a_cw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid && !cw_ready |=> cw_valid && $stable(
      cw_data
  ) && $stable(
      cw_last
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(done_cpl));

  // ---------------------------------------------------------------------------
  // Job framing
  // ---------------------------------------------------------------------------
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> !busy_q);

  a_info_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    info_valid && info_ready |-> busy_q && !refused_q && info_seen_q < info_beats_q
                                && info_last == (info_seen_q == info_beats_q - 1));

  a_et_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    et_req_valid |-> busy_q && !refused_q && et_req_copy == copy_q
                     && int'(et_req_addr) == req_seen_q && req_seen_q < words_q);

  a_rel_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid |-> busy_q && !rel_seen_q && rel_copy == copy_q && (refused_q || rsp_seen_q == words_q));

  a_no_rsp_after_rel :
  assert property (@(posedge clk) disable iff (!rst_n) et_rsp_valid |-> !rel_seen_q);

  a_cw_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cw_valid && cw_ready |-> busy_q && !refused_q && cw_last == (cw_seen_q == cw_beats_q - 1));

  a_done_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> busy_q && (rel_seen_q || rel_valid) && (refused_q || (cw_seen_q == cw_beats_q && cols_seen_q == rows_q)));

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> done_cpl.op == OP_ENCODE && done_cpl.iters == '0 && !done_cpl.harq_erased
                   && (done_cpl.status == ST_BAD_PROFILE) == refused_q
                   && (done_cpl.status == ST_CONVERGED) == !refused_q
                   && (done_cpl.cause == CAUSE_NONE) == !refused_q);

  // ---------------------------------------------------------------------------
  // Scan starts
  // ---------------------------------------------------------------------------
  // A scan starts only after the one before is done, and at least five cycles
  // after that done, so no edge of the old scan is left in its stages.
  localparam int SCAN_GAP = 5;

  logic scan_busy_q;
  int   since_scan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q  <= 1'b0;
      since_scan_q <= SCAN_GAP;
    end else begin
      if (scan_start) begin
        scan_busy_q <= 1'b1;
      end else if (scan_done) begin
        scan_busy_q <= 1'b0;
      end
      if (scan_done) begin
        since_scan_q <= 0;
      end else if (since_scan_q < SCAN_GAP) begin
        since_scan_q <= since_scan_q + 1;
      end
    end
  end

  a_scan_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !scan_busy_q && since_scan_q >= SCAN_GAP - 1)
  else $error("scan started %0d cycles after the last done, busy %0d", since_scan_q + 1, scan_busy_q);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  a_word_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) scan_word_count <= 2'd2);

  a_word_pop :
  assert property (@(posedge clk) disable iff (!rst_n) scan_word_pop |-> scan_word_count != '0);

  a_par_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) scan_par_count <= 5'd16);

  a_par_pop :
  assert property (@(posedge clk) disable iff (!rst_n) scan_par_pop |-> scan_par_count != '0);

  a_rowq_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) scan_rowq_count <= 3'd4);

  a_rowq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) scan_rowq_pop |-> scan_rowq_count != '0);

  a_row_has_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) scan_rowq_push |-> scan_row_parity != '0);

  a_colq_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) solve_colq_count <= 3'd4);

  a_colq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) solve_colq_pop |-> solve_colq_count != '0);

  // ---------------------------------------------------------------------------
  // Solve rate
  // ---------------------------------------------------------------------------
  // Once the first column is in the loop, a slot enters it every cycle until
  // the final column, so a column of weight 2 takes exactly one cycle.
  a_solve_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) solve_loop_valid && !solve_loop_last_col |=> solve_loop_valid);

  a_solve_after_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
    solve_col_read |-> busy_q && !refused_q && rsp_seen_q == words_q);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_ready && done_cpl.status == ST_BAD_PROFILE);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_info_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) info_valid && !info_ready);

  c_cw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) cw_valid && !cw_ready);

  c_edge_table_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) et_req_valid && !et_req_ready);

  c_done_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready);

endmodule
