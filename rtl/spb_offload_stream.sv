// =============================================================================
// spb_offload_stream.sv : Offload input stream and HARQ write-back
// =============================================================================

// A decode stream reads its LLRs and, unless the buffer is new or erased, its
// old HARQ buffer, passes both through rate recovery and writes the combined
// buffer back. An encode stream reads its information bytes. One stream runs
// at a time, and it ends when its write-back data is sent. Its outcome and the
// release of its process wait in order for the write-back response.
module spb_offload_stream
  import spb_pkg::*;
#(
  parameter int TRACK_DEPTH = NUM_FRAMES,
  parameter int LEN_W       = 16
) (
  input logic clk,
  input logic rst_n,

  // Stream start and the head job
  input logic                              stream_start,
  input spb_job_t                          head_job,
  input spb_prof_hdr_t                     head_hdr,
  input spb_prof_derived_t                 head_derived,
  input logic              [   AXI_AW-1:0] head_in_addr,
  input logic              [    LEN_W-1:0] head_length,
  input logic              [   AXI_AW-1:0] head_harq_addr,
  input logic              [LLR_CNT_W-1:0] head_code,
  input logic                              head_erase,

  // Running stream
  output logic             stream_active,
  output logic             stream_enc,
  output logic [SEQ_W-1:0] stream_seq,
  input  logic             aborted,
  input  logic             enc_ready,
  input  logic             enc_end,
  output logic             read_err_now,
  input  logic             abort_valid,
  input  logic [SEQ_W-1:0] abort_seq,

  // HARQ write-back and release
  output logic              wb_begin,
  output logic [HARQ_W-1:0] wb_proc,
  output logic              rel_valid,
  output logic [HARQ_W-1:0] rel_proc,
  output logic              rel_ok,

  // Input stream (LLRs or information bytes)
  output logic               in_cmd_valid,
  input  logic               in_cmd_ready,
  output logic [ AXI_AW-1:0] in_cmd_addr,
  output logic [  LEN_W-1:0] in_cmd_len,
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [AXIS_DW-1:0] in_data,
  input  logic               in_last,
  input  logic               in_err,

  // Old HARQ buffer
  output logic               old_cmd_valid,
  input  logic               old_cmd_ready,
  output logic [ AXI_AW-1:0] old_cmd_addr,
  output logic [  LEN_W-1:0] old_cmd_len,
  input  logic               old_valid,
  output logic               old_ready,
  input  logic [AXIS_DW-1:0] old_data,
  input  logic               old_err,

  // HARQ write-back
  output logic               wb_cmd_valid,
  input  logic               wb_cmd_ready,
  output logic [ AXI_AW-1:0] wb_cmd_addr,
  output logic [  LEN_W-1:0] wb_cmd_len,
  output logic               wb_valid,
  input  logic               wb_ready,
  output logic [AXIS_DW-1:0] wb_data,
  input  logic               wb_done,
  input  logic               wb_err,

  // Rate recovery
  output logic                                rr_job_valid,
  input  logic                                rr_job_ready,
  output logic [        COL_W-1:0]            rr_job_n,
  output logic [    FIELD_M_W-1:0]            rr_job_m,
  output logic [        COL_W-1:0]            rr_job_k,
  output logic [        COL_W-1:0]            rr_job_punct,
  output logic [    LLR_CNT_W-1:0]            rr_job_llrs,
  output logic                                rr_job_new_data,
  output logic                                rr_job_erase,
  output logic                                rr_tx_valid,
  input  logic                                rr_tx_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_tx_data,
  output logic                                rr_tx_last,
  output logic                                rr_old_valid,
  input  logic                                rr_old_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_old_data,
  input  logic                                rr_wb_valid,
  output logic                                rr_wb_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_wb_data,
  input  logic                                rr_wb_last,
  input  logic                                rr_done_valid,
  output logic                                rr_done_ready,
  input  logic                                rr_done_length_error,

  // Stream outcomes for the result path
  output logic                   track_room,
  output logic                   pend_valid,
  output logic       [SEQ_W-1:0] pend_seq,
  output logic                   track_valid,
  output logic       [SEQ_W-1:0] track_seq,
  output spb_cause_e             track_cause,
  input  logic                   track_pop,

  // Data errors
  output logic              data_error,
  output logic              data_error_write,
  output logic [RING_W-1:0] data_error_ring
);

  localparam int TW = $clog2(TRACK_DEPTH);

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_beat_t;
  typedef logic [LLR_CNT_W-1:0] count_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [TW-1:0] tptr_t;
  typedef logic [TW:0] tcount_t;

  typedef enum logic [2:0] {
    W_NONE,
    W_CMD,
    W_DATA,
    W_DROP,
    W_END
  } wb_state_e;

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  logic              st_active_q;
  logic              st_enc_q;
  logic [SEQ_W-1:0]  st_seq_q;
  logic [RING_W-1:0] st_ring_q;
  logic [HARQ_W-1:0] st_proc_q;
  logic [AXI_AW-1:0] st_in_addr_q;
  len_t              st_len_q;
  logic [AXI_AW-1:0] st_harq_addr_q;
  count_t            st_code_q;
  logic              st_use_old_q;
  logic [COL_W-1:0]  st_n_q;
  logic [FIELD_M_W-1:0] st_m_q;
  logic [COL_W-1:0]  st_k_q;
  logic [COL_W-1:0]  st_punct_q;
  logic              st_new_data_q;
  logic              st_erase_q;
  logic              in_sent_q;
  logic              old_sent_q;
  logic              rr_sent_q;
  logic              rr_done_q;
  logic              enc_done_q;
  spb_cause_e        err_cause;
  logic              read_err_q;
  logic              length_err_q;
  wb_state_e         wb_state_q;
  logic              wb_used_q;
  logic              finish;
  logic              abort_any;
  logic              encode;

  assign encode    = head_job.op == OP_ENCODE;
  assign abort_any = aborted;
  assign finish    = st_active_q && (st_enc_q ? enc_done_q : rr_done_q && wb_state_q == W_END);

  assign stream_active = st_active_q;
  assign stream_seq    = st_seq_q;
  assign stream_enc    = st_enc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_active_q <= 1'b0;
      in_sent_q   <= 1'b0;
      old_sent_q  <= 1'b0;
      rr_sent_q   <= 1'b0;
      rr_done_q   <= 1'b0;
    end else if (stream_start) begin
      st_active_q <= 1'b1;
      in_sent_q   <= 1'b0;
      old_sent_q  <= 1'b0;
      rr_sent_q   <= 1'b0;
      rr_done_q   <= 1'b0;
    end else begin
      if (finish) begin
        st_active_q <= 1'b0;
      end
      if (in_cmd_valid && in_cmd_ready) begin
        in_sent_q <= 1'b1;
      end
      if (old_cmd_valid && old_cmd_ready) begin
        old_sent_q <= 1'b1;
      end
      if (rr_job_valid && rr_job_ready) begin
        rr_sent_q <= 1'b1;
      end
      if (rr_done_valid) begin
        rr_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_done_q <= 1'b0;
    end else if (stream_start) begin
      enc_done_q <= 1'b0;
    end else if (enc_end) begin
      enc_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      st_enc_q       <= encode;
      st_seq_q       <= head_job.seq;
      st_ring_q      <= head_job.ring;
      st_proc_q      <= head_job.harq;
      st_in_addr_q   <= head_in_addr;
      st_len_q       <= head_length;
      st_harq_addr_q <= head_harq_addr;
      st_code_q      <= head_code;
      st_use_old_q   <= !head_job.new_data && !head_erase;
      st_n_q         <= head_hdr.n;
      st_m_q         <= head_hdr.m;
      st_k_q         <= head_derived.k;
      st_punct_q     <= head_hdr.punct[head_job.rv];
      st_new_data_q  <= head_job.new_data;
      st_erase_q     <= head_erase;
    end
  end

  assign in_cmd_valid  = st_active_q && !in_sent_q;
  assign in_cmd_addr   = st_in_addr_q;
  assign in_cmd_len    = st_len_q;
  assign old_cmd_valid = st_active_q && !st_enc_q && st_use_old_q && !old_sent_q;
  assign old_cmd_addr  = st_harq_addr_q;
  assign old_cmd_len   = len_t'(st_code_q);

  assign rr_job_valid    = st_active_q && !st_enc_q && !rr_sent_q;
  assign rr_job_n        = st_n_q;
  assign rr_job_m        = st_m_q;
  assign rr_job_k        = st_k_q;
  assign rr_job_punct    = st_punct_q;
  assign rr_job_llrs     = count_t'(st_len_q);
  assign rr_job_new_data = st_new_data_q;
  assign rr_job_erase    = st_erase_q;
  assign rr_done_ready   = 1'b1;

  // Decode: LLRs and the old buffer through rate recovery
  assign rr_tx_valid  = st_active_q && !st_enc_q && in_valid;
  assign rr_tx_data   = llr_beat_t'(in_data);
  assign rr_tx_last   = in_last;
  assign in_ready     = st_enc_q ? st_active_q && enc_ready : st_active_q && rr_tx_ready;
  assign rr_old_valid = old_valid;
  assign rr_old_data  = llr_beat_t'(old_data);
  assign old_ready    = rr_old_ready;

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // The write-back starts with the first combined beat. A stream aborted before
  // then leaves the buffer untouched and drops its combined beats.
  logic rr_wb_fire;

  assign wb_cmd_valid = wb_state_q == W_CMD;
  assign wb_cmd_addr  = st_harq_addr_q;
  assign wb_cmd_len   = len_t'(st_code_q);
  assign wb_valid     = wb_state_q == W_DATA && rr_wb_valid;
  assign wb_data      = AXIS_DW'(rr_wb_data);
  assign rr_wb_ready  = wb_state_q == W_DROP || (wb_state_q == W_NONE && abort_any)
                     || (wb_state_q == W_DATA && wb_ready);
  assign rr_wb_fire   = rr_wb_valid && rr_wb_ready;
  assign wb_begin     = wb_cmd_valid && wb_cmd_ready;
  assign wb_proc      = st_proc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_state_q <= W_NONE;
      wb_used_q  <= 1'b0;
    end else if (stream_start) begin
      wb_state_q <= W_NONE;
      wb_used_q  <= 1'b0;
    end else begin
      case (wb_state_q)
        W_NONE: begin
          if (rr_wb_valid && abort_any) begin
            wb_state_q <= rr_wb_last ? W_END : W_DROP;
          end else if (rr_wb_valid && st_active_q && !st_enc_q) begin
            wb_state_q <= W_CMD;
          end
        end
        W_CMD: begin
          if (wb_cmd_ready) begin
            wb_state_q <= W_DATA;
            wb_used_q  <= 1'b1;
          end
        end
        W_DATA: begin
          if (rr_wb_fire && rr_wb_last) begin
            wb_state_q <= W_END;
          end
        end
        W_DROP: begin
          if (rr_wb_fire && rr_wb_last) begin
            wb_state_q <= W_END;
          end
        end
        W_END: begin
        end
        default: begin
          wb_state_q <= W_END;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read errors
  // ---------------------------------------------------------------------------
  assign read_err_now = st_active_q && !read_err_q
                     && ((in_valid && in_ready && in_err) || (old_valid && old_ready && old_err));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_err_q <= 1'b0;
    end else if (stream_start) begin
      read_err_q <= 1'b0;
    end else if (read_err_now) begin
      read_err_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-backs awaiting their response
  // ---------------------------------------------------------------------------
  // Outcomes leave in stream order. The write channel returns its responses in
  // command order, so each one is queued until the oldest stream that wrote
  // back reaches the head. The queues share the room of the outcome queue.
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [RING_W-1:0] ring;
    logic [HARQ_W-1:0] proc;
    logic              decode;
    logic              wrote;
    logic              ok;
    logic              read_err;
  } pend_t;

  pend_t [TRACK_DEPTH-1:0] pend_q;
  tptr_t                   p_rd_q;
  tptr_t                   p_wr_q;
  tcount_t                 p_count_q;
  pend_t                   pend_in;
  pend_t                   pend_head;
  logic [TRACK_DEPTH-1:0]  rsp_err_q;
  tptr_t                   r_rd_q;
  tptr_t                   r_wr_q;
  tcount_t                 r_count_q;
  logic                    pend_pop;
  logic                    pend_wb_err;

  always_comb begin
    pend_in          = '0;
    pend_in.seq      = st_seq_q;
    pend_in.ring     = st_ring_q;
    pend_in.proc     = st_proc_q;
    pend_in.decode   = !st_enc_q;
    pend_in.wrote    = wb_used_q;
    pend_in.ok       = !abort_any && !read_err_q && !length_err_q
                    && !(abort_valid && abort_seq == st_seq_q);
    pend_in.read_err = read_err_q;
  end

  assign pend_head   = pend_q[p_rd_q];
  assign pend_valid  = p_count_q != '0;
  assign pend_seq    = pend_head.seq;
  assign pend_wb_err = pend_head.wrote && rsp_err_q[r_rd_q];

  // A read error of the running stream takes the data error port first
  assign pend_pop = p_count_q != '0 && (!pend_head.wrote || r_count_q != '0) && !read_err_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_rd_q    <= '0;
      p_wr_q    <= '0;
      p_count_q <= '0;
      r_rd_q    <= '0;
      r_wr_q    <= '0;
      r_count_q <= '0;
    end else begin
      if (finish) begin
        p_wr_q <= p_wr_q + tptr_t'(1);
      end
      if (pend_pop) begin
        p_rd_q <= p_rd_q + tptr_t'(1);
      end
      p_count_q <= p_count_q + tcount_t'(finish) - tcount_t'(pend_pop);
      if (wb_done) begin
        r_wr_q <= r_wr_q + tptr_t'(1);
      end
      if (pend_pop && pend_head.wrote) begin
        r_rd_q <= r_rd_q + tptr_t'(1);
      end
      r_count_q <= r_count_q + tcount_t'(wb_done) - tcount_t'(pend_pop && pend_head.wrote);
    end
  end

  // An abort of a job whose write-back is awaited still leaves its buffer invalid
  always_ff @(posedge clk) begin
    if (finish) begin
      pend_q[p_wr_q] <= pend_in;
    end
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if (abort_valid && pend_q[i].seq == abort_seq && !(finish && p_wr_q == tptr_t'(unsigned'(i)))) begin
        pend_q[i].ok <= 1'b0;
      end
    end
    if (wb_done) begin
      rsp_err_q[r_wr_q] <= wb_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream outcomes
  // ---------------------------------------------------------------------------
  logic [TRACK_DEPTH-1:0][SEQ_W-1:0] track_seq_q;
  spb_cause_e [TRACK_DEPTH-1:0]      track_cause_q;
  tptr_t                             t_rd_q;
  tptr_t                             t_wr_q;
  tcount_t                           t_count_q;

  assign track_room  = t_count_q + p_count_q < tcount_t'(TRACK_DEPTH);
  assign track_valid = t_count_q != '0;
  assign track_seq   = track_seq_q[t_rd_q];
  assign track_cause = track_cause_q[t_rd_q];

  always_comb begin
    err_cause = CAUSE_NONE;
    if (pend_head.read_err) begin
      err_cause = CAUSE_AXI_READ;
    end else if (pend_wb_err) begin
      err_cause = CAUSE_AXI_WRITE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rd_q    <= '0;
      t_wr_q    <= '0;
      t_count_q <= '0;
    end else begin
      if (pend_pop) begin
        t_wr_q <= t_wr_q + tptr_t'(1);
      end
      if (track_pop) begin
        t_rd_q <= t_rd_q + tptr_t'(1);
      end
      t_count_q <= t_count_q + tcount_t'(pend_pop) - tcount_t'(track_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pend_pop) begin
      track_seq_q[t_wr_q]   <= pend_head.seq;
      track_cause_q[t_wr_q] <= err_cause;
    end
  end

  // HARQ release once the write-back has its response
  assign rel_valid = pend_pop && pend_head.decode;
  assign rel_proc  = pend_head.proc;
  assign rel_ok    = pend_head.ok && !pend_wb_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_err_q <= 1'b0;
    end else if (stream_start) begin
      length_err_q <= 1'b0;
    end else if (rr_done_valid && rr_done_length_error) begin
      length_err_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Data errors
  // ---------------------------------------------------------------------------
  assign data_error       = read_err_now || (pend_pop && pend_wb_err);
  assign data_error_write = !read_err_now;
  assign data_error_ring  = read_err_now ? st_ring_q : pend_head.ring;

endmodule
