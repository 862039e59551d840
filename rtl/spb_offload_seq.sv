// =============================================================================
// spb_offload_seq.sv : Offload job queue, streams and abort routing
// =============================================================================

// Jobs leave the queue in acceptance order after their length check. A good
// decode job locks its HARQ process, enters the core, and then streams its
// LLRs and its old buffer through rate recovery while the combined buffer is
// written back; an encode job streams its information bytes. One stream runs
// at a time, and it ends when the write-back has its last response.
module spb_offload_seq
  import spb_pkg::*;
#(
  parameter int JOB_DEPTH   = 4,
  parameter int TRACK_DEPTH = NUM_FRAMES,
  parameter int LEN_W       = 16,
  parameter int ERASED_W    = 6
) (
  input logic clk,
  input logic rst_n,

  // Accepted jobs
  output logic              job_room,
  input  logic              job_push,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_derived,
  input  spb_desc_t         job_desc,

  // HARQ process locks
  output logic              lock_req,
  output logic [HARQ_W-1:0] lock_proc,
  output logic [SLOT_W-1:0] lock_slot,
  output logic [ GEN_W-1:0] lock_gen,
  output logic              lock_new_data,
  input  logic              lock_grant,
  input  logic              lock_erase,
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
  input  logic                                rr_llr_valid,
  output logic                                rr_llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data,
  input  logic                                rr_llr_last,
  input  logic                                rr_wb_valid,
  output logic                                rr_wb_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_wb_data,
  input  logic                                rr_wb_last,
  input  logic                                rr_done_valid,
  output logic                                rr_done_ready,
  input  logic                                rr_done_length_error,

  // Decoder core
  output logic                                             core_job_valid,
  input  logic                                             core_job_ready,
  output spb_job_t                                         core_job,
  output spb_prof_hdr_t                                    core_job_hdr,
  output spb_prof_derived_t                                core_job_derived,
  output logic                                             core_llr_valid,
  input  logic                                             core_llr_ready,
  output logic              [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  output logic                                             core_llr_last,
  output logic                                             core_llr_abort,
  output spb_cause_e                                       core_llr_cause,
  output logic                                             core_abort_valid,
  output logic              [        SEQ_W-1:0]            core_abort_seq,

  // Stream outcomes for the result path
  output logic                   track_valid,
  output logic       [SEQ_W-1:0] track_seq,
  output spb_cause_e             track_cause,
  input  logic                   track_pop,
  output logic                   stream_active,
  output logic       [SEQ_W-1:0] stream_seq,

  // Results taken, their HARQ erasure, and software aborts by sequence number
  input  logic                res_taken,
  input  logic [ERASED_W-1:0] res_seq,
  output logic                res_erased,
  input  logic                abort_valid,
  input  logic [   SEQ_W-1:0] abort_seq,

  // Data errors
  output logic              data_error,
  output logic              data_error_write,
  output logic [RING_W-1:0] data_error_ring
);

  localparam int QW = $clog2(JOB_DEPTH);
  localparam int TW = $clog2(TRACK_DEPTH);

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = 4'd8;

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_beat_t;
  typedef logic [LLR_CNT_W-1:0] count_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [QW-1:0] qptr_t;
  typedef logic [QW:0] qcount_t;
  typedef logic [TW-1:0] tptr_t;
  typedef logic [TW:0] tcount_t;

  // Entries from the head, modulo the queue size
  function automatic qptr_t from_head(qptr_t at, qptr_t first);
    return at - first;
  endfunction

  typedef struct packed {
    spb_job_t              job;
    spb_prof_hdr_t         hdr;
    spb_prof_derived_t     derived;
    logic [AXI_AW-1:0]     in_addr;
    logic [LEN_W-1:0]      length;
    logic [AXI_AW-1:0]     harq_addr;
  } entry_t;

  typedef enum logic [2:0] {
    H_IDLE,
    H_CHECK,
    H_DECIDE,
    H_LOCK,
    H_ISSUE,
    H_FAILED,
    H_LONE
  } head_state_e;

  typedef enum logic [2:0] {
    W_NONE,
    W_CMD,
    W_DATA,
    W_WAIT,
    W_DROP,
    W_END
  } wb_state_e;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  entry_t [JOB_DEPTH-1:0] queue_q;
  qptr_t                  q_rd_q;
  qptr_t                  q_wr_q;
  qcount_t                q_count_q;
  entry_t                 head;
  entry_t                 incoming;
  logic                   head_valid;
  logic                   q_pop;
  logic [JOB_DEPTH-1:0]   mark;
  logic [JOB_DEPTH-1:0]   marked_q;
  logic                   head_marked;

  assign job_room   = q_count_q != qcount_t'(JOB_DEPTH);
  assign head_valid = q_count_q != '0;
  assign head       = queue_q[q_rd_q];
  assign head_marked = marked_q[q_rd_q];

  always_comb begin
    incoming           = '0;
    incoming.job       = job;
    incoming.hdr       = job_hdr;
    incoming.derived   = job_derived;
    incoming.in_addr   = {job_desc.in_addr_hi, job_desc.in_addr_lo};
    incoming.length    = job_desc.length;
    incoming.harq_addr = {job_desc.harq_addr_hi, job_desc.harq_addr_lo};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd_q    <= '0;
      q_wr_q    <= '0;
      q_count_q <= '0;
      marked_q  <= '0;
    end else begin
      for (int i = 0; i < JOB_DEPTH; i++) begin
        if (mark[i]) begin
          marked_q[i] <= 1'b1;
        end
      end
      if (job_push) begin
        q_wr_q             <= q_wr_q + qptr_t'(1);
        marked_q[q_wr_q]   <= 1'b0;
      end
      if (q_pop) begin
        q_rd_q <= q_rd_q + qptr_t'(1);
      end
      q_count_q <= q_count_q + qcount_t'(job_push) - qcount_t'(q_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      queue_q[q_wr_q] <= incoming;
    end
  end

  // ---------------------------------------------------------------------------
  // Length check
  // ---------------------------------------------------------------------------
  // Decode input is (N - P(RV)).m LLRs, encode input ceil(K.m / 8) bytes.
  head_state_e      state_q;
  logic [1:0]       check_step_q;
  logic             gf256_q;
  logic [COL_W-1:0] diff_q;
  count_t           prod_q;
  count_t           code_q;
  logic             len_bad_q;
  spb_cause_e       fail_cause_q;
  logic             encode;

  assign encode = head.job.op == OP_ENCODE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gf256_q   <= 1'b0;
      len_bad_q <= 1'b0;
    end else begin
      if (state_q == H_IDLE) begin
        gf256_q <= head.hdr.m == FIELD_GF256;
      end
      if (state_q == H_CHECK && check_step_q == 2'd1) begin
        len_bad_q <= (encode ? (len_t'(prod_q) + len_t'(7)) >> 3 : len_t'(prod_q)) != head.length;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == H_IDLE) begin
      diff_q <= head.hdr.n - (encode ? head.hdr.mrows : head.hdr.punct[head.job.rv]);
    end
    if (state_q == H_CHECK && check_step_q == 2'd0) begin
      prod_q <= gf256_q ? count_t'(diff_q) << 3 : (count_t'(diff_q) << 2) + (count_t'(diff_q) << 1);
      code_q <= gf256_q ? count_t'(head.hdr.n) << 3
                        : (count_t'(head.hdr.n) << 2) + (count_t'(head.hdr.n) << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  logic       erase_q;
  logic       core_job_fire;
  logic       stream_start;
  logic       st_active_q;
  logic       track_room;
  logic       fail_now;
  spb_cause_e fail_now_cause;

  assign core_job_fire = core_job_valid && core_job_ready;
  assign stream_start  = state_q == H_ISSUE && core_job_fire;

  always_comb begin
    fail_now       = 1'b1;
    fail_now_cause = head.job.copy_cause;
    if (!head.job.copy_ok) begin
      fail_now_cause = head.job.copy_cause;
    end else if (len_bad_q) begin
      fail_now_cause = CAUSE_LENGTH;
    end else if (head_marked) begin
      fail_now_cause = CAUSE_SW_ABORT;
    end else begin
      fail_now = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= H_IDLE;
      check_step_q <= '0;
    end else begin
      case (state_q)
        H_IDLE: begin
          if (head_valid) begin
            state_q      <= H_CHECK;
            check_step_q <= '0;
          end
        end
        H_CHECK: begin
          check_step_q <= check_step_q + 2'd1;
          if (check_step_q == 2'd1) begin
            state_q <= H_DECIDE;
          end
        end
        H_DECIDE: begin
          if (fail_now) begin
            state_q <= H_FAILED;
          end else if (!st_active_q && track_room) begin
            state_q <= encode ? H_ISSUE : H_LOCK;
          end
        end
        H_LOCK: begin
          if (head_marked) begin
            state_q <= H_FAILED;
          end else if (lock_grant) begin
            state_q <= H_ISSUE;
          end
        end
        H_ISSUE: begin
          if (core_job_fire) begin
            state_q <= H_IDLE;
          end
        end
        H_FAILED: begin
          if (core_job_fire) begin
            state_q <= head.job.copy_ok ? H_LONE : H_IDLE;
          end
        end
        H_LONE: begin
          if (core_llr_ready) begin
            state_q <= H_IDLE;
          end
        end
        default: begin
          state_q <= H_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_cause_q <= CAUSE_NONE;
      erase_q      <= 1'b0;
    end else begin
      if (state_q == H_DECIDE) begin
        fail_cause_q <= fail_now_cause;
        erase_q      <= 1'b0;
      end
      if (state_q == H_LOCK && head_marked) begin
        fail_cause_q <= CAUSE_SW_ABORT;
      end
      if (lock_grant) begin
        erase_q <= lock_erase;
      end
    end
  end

  assign q_pop = (core_job_fire && !(state_q == H_FAILED && head.job.copy_ok))
              || (state_q == H_LONE && core_llr_ready);

  assign lock_req      = state_q == H_LOCK && !head_marked;
  assign lock_proc     = head.job.harq;
  assign lock_slot     = head.job.slot;
  assign lock_gen      = head.job.gen;
  assign lock_new_data = head.job.new_data;

  // A failed job with a good copy waits for the stream before it, since its
  // abort beat follows that stream on the LLR port.
  assign core_job_valid   = state_q == H_ISSUE
                         || (state_q == H_FAILED && (!head.job.copy_ok || !st_active_q));
  assign core_job         = head.job;
  assign core_job_hdr     = head.hdr;
  assign core_job_derived = head.derived;

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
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
  logic              aborted_q;
  spb_cause_e        llr_cause_q;
  spb_cause_e        err_cause;
  logic              read_err_q;
  logic              length_err_q;
  wb_state_e         wb_state_q;
  logic              wb_err_q;
  logic              finish;
  logic              stream_abort;
  logic              abort_any;

  assign abort_any = aborted_q;
  assign finish    = st_active_q && (st_enc_q ? enc_done_q : rr_done_q && wb_state_q == W_END);

  assign stream_active = st_active_q;
  assign stream_seq    = st_seq_q;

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

  always_ff @(posedge clk) begin
    if (stream_start) begin
      st_enc_q       <= encode;
      st_seq_q       <= head.job.seq;
      st_ring_q      <= head.job.ring;
      st_proc_q      <= head.job.harq;
      st_in_addr_q   <= head.in_addr;
      st_len_q       <= head.length;
      st_harq_addr_q <= head.harq_addr;
      st_code_q      <= code_q;
      st_use_old_q   <= !head.job.new_data && !erase_q;
      st_n_q         <= head.hdr.n;
      st_m_q         <= head.hdr.m;
      st_k_q         <= head.derived.k;
      st_punct_q     <= head.hdr.punct[head.job.rv];
      st_new_data_q  <= head.job.new_data;
      st_erase_q     <= erase_q;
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
      wb_err_q   <= 1'b0;
    end else if (stream_start) begin
      wb_state_q <= W_NONE;
      wb_err_q   <= 1'b0;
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
          end
        end
        W_DATA: begin
          if (rr_wb_fire && rr_wb_last) begin
            wb_state_q <= W_WAIT;
          end
        end
        W_WAIT: begin
          if (wb_done) begin
            wb_state_q <= W_END;
            wb_err_q   <= wb_err;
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
  // Stream to the core
  // ---------------------------------------------------------------------------
  // Encode streams come straight from the input; a beat with an error response
  // is never passed on. An abort ends the stream with an abort beat once the
  // beat on the port has been taken.
  logic       src_valid;
  llr_beat_t  src_data;
  logic       src_last;
  logic       src_bad;
  logic       src_ready;
  logic       src_fire;
  logic       llr_last_sent_q;
  logic       llr_abort_pend_q;
  logic       llr_drop_q;
  logic       llr_hold_q;
  logic       send_abort;
  logic       core_llr_fire;
  logic       llr_src_ended;
  logic       src_ended_q;
  logic       start_hit;

  assign src_valid = st_enc_q ? st_active_q && in_valid : rr_llr_valid;
  assign src_data  = st_enc_q ? llr_beat_t'(in_data) : rr_llr_data;
  assign src_last  = st_enc_q ? in_last : rr_llr_last;
  assign src_bad   = st_enc_q && in_err;

  logic lone;

  assign lone           = state_q == H_LONE;
  assign send_abort     = llr_abort_pend_q && !llr_hold_q;
  assign core_llr_valid = lone || send_abort
                       || (src_valid && !src_bad && !llr_drop_q && (!llr_abort_pend_q || llr_hold_q));
  assign core_llr_data  = (lone || send_abort) ? llr_beat_t'('0) : src_data;
  assign core_llr_last  = lone || send_abort || src_last;
  assign core_llr_abort = lone || send_abort;
  assign core_llr_cause = lone ? fail_cause_q : llr_cause_q;
  assign core_llr_fire  = core_llr_valid && core_llr_ready && !lone;
  assign src_ready      = llr_drop_q || src_bad || (core_llr_ready && !send_abort && !lone);
  assign src_fire       = src_valid && src_ready;
  assign rr_llr_ready   = !st_enc_q && src_ready;
  assign in_ready       = st_enc_q ? st_active_q && src_ready : st_active_q && rr_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_last_sent_q  <= 1'b0;
      llr_abort_pend_q <= 1'b0;
      llr_drop_q       <= 1'b0;
      llr_hold_q       <= 1'b0;
      enc_done_q       <= 1'b0;
    end else begin
      llr_hold_q <= core_llr_valid && !core_llr_ready && !send_abort;
      if (stream_start) begin
        llr_last_sent_q  <= 1'b0;
        llr_abort_pend_q <= start_hit || head_marked;
        llr_drop_q       <= 1'b0;
        enc_done_q       <= 1'b0;
      end else begin
        if (core_llr_fire && core_llr_last) begin
          llr_last_sent_q <= 1'b1;
        end
        if (send_abort && core_llr_ready) begin
          llr_abort_pend_q <= 1'b0;
          llr_drop_q       <= !llr_src_ended;
        end else if (stream_abort && !llr_last_sent_q && !(core_llr_fire && core_llr_last)) begin
          llr_abort_pend_q <= 1'b1;
        end else if (core_llr_fire && core_llr_last) begin
          llr_abort_pend_q <= 1'b0;
        end
        if (llr_drop_q && src_fire && src_last) begin
          llr_drop_q <= 1'b0;
        end
        if (st_enc_q && src_fire && src_last) begin
          enc_done_q <= 1'b1;
        end
      end
    end
  end

  // The source stream can end while an abort beat waits, for example when the
  // last input beat carried an error and was dropped.
  assign llr_src_ended = src_ended_q || (src_fire && src_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_ended_q <= 1'b0;
    end else if (stream_start) begin
      src_ended_q <= 1'b0;
    end else if (src_fire && src_last) begin
      src_ended_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read errors
  // ---------------------------------------------------------------------------
  logic read_err_now;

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
  // Abort routing
  // ---------------------------------------------------------------------------
  // Jobs res_seq to issue_seq - 1 are in the core, issue_seq to accept_seq - 1
  // in the queue; older jobs have their final status.
  logic [SEQ_W-1:0] res_seq_q;
  logic [SEQ_W-1:0] issue_seq_q;
  logic [SEQ_W-1:0] accept_seq_q;
  logic [SEQ_W-1:0] age;
  logic             in_core;
  logic             in_queue;
  logic             to_core;
  logic             sw_stream;
  logic             rd_abort;
  logic             core_abort_q;
  logic [SEQ_W-1:0] core_abort_seq_q;
  logic             failed_named;

  logic [(1 << ERASED_W)-1:0] failed_q;

  assign age      = abort_seq - res_seq_q;
  assign in_core  = age < issue_seq_q - res_seq_q;
  assign in_queue = !in_core && age < accept_seq_q - res_seq_q;
  assign to_core  = abort_valid && (in_core || (in_queue && core_job_fire && abort_seq == head.job.seq));
  assign sw_stream = to_core && st_active_q && abort_seq == st_seq_q && !aborted_q && !stream_start;
  assign start_hit = to_core && stream_start && abort_seq == head.job.seq;
  assign rd_abort  = read_err_now && !aborted_q && !sw_stream;

  // A job that failed a check here has its final status, so an abort of it is
  // not passed on to the core, which would turn it into SW_ABORT.
  assign failed_named = in_core ? failed_q[abort_seq[ERASED_W-1:0]] : state_q == H_FAILED;

  always_comb begin
    mark = '0;
    for (int i = 0; i < JOB_DEPTH; i++) begin
      if (abort_valid && in_queue && !to_core && qcount_t'(from_head(
              qptr_t'(unsigned'(i)), q_rd_q
          )) < q_count_q && queue_q[i].job.seq == abort_seq) begin
        mark[i] = 1'b1;
      end
    end
  end

  // Software aborts of jobs in the core reach it by sequence number; a stream
  // ends with an abort beat that carries the first cause.
  assign stream_abort = sw_stream || rd_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_seq_q    <= '0;
      issue_seq_q  <= '0;
      accept_seq_q <= '0;
      core_abort_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else begin
      if (res_taken) begin
        res_seq_q <= res_seq_q + SEQ_W'(1'b1);
      end
      if (core_job_fire) begin
        issue_seq_q <= issue_seq_q + SEQ_W'(1'b1);
      end
      if (job_push) begin
        accept_seq_q <= accept_seq_q + SEQ_W'(1'b1);
      end
      core_abort_q <= to_core && !failed_named;
      if (stream_start) begin
        aborted_q <= start_hit || head_marked;
      end else if (stream_abort) begin
        aborted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (to_core) begin
      core_abort_seq_q <= abort_seq;
    end
    if (stream_start || sw_stream) begin
      llr_cause_q <= CAUSE_SW_ABORT;
    end else if (rd_abort) begin
      llr_cause_q <= CAUSE_AXI_READ;
    end
  end

  assign core_abort_valid = core_abort_q;
  assign core_abort_seq   = core_abort_seq_q;

  // ---------------------------------------------------------------------------
  // HARQ erasure and check failures by job
  // ---------------------------------------------------------------------------
  // Jobs in flight are at most four rings of 16, so the low sequence bits name
  // one job.
  logic [(1 << ERASED_W)-1:0] erased_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= '0;
      failed_q <= '0;
    end else if (core_job_fire) begin
      erased_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_ISSUE && erase_q;
      failed_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_FAILED;
    end
  end

  assign res_erased = erased_q[res_seq];

  // ---------------------------------------------------------------------------
  // Stream outcomes
  // ---------------------------------------------------------------------------
  logic [TRACK_DEPTH-1:0][SEQ_W-1:0] track_seq_q;
  spb_cause_e [TRACK_DEPTH-1:0]      track_cause_q;
  tptr_t                             t_rd_q;
  tptr_t                             t_wr_q;
  tcount_t                           t_count_q;

  assign track_room  = t_count_q != tcount_t'(TRACK_DEPTH);
  assign track_valid = t_count_q != '0;
  assign track_seq   = track_seq_q[t_rd_q];
  assign track_cause = track_cause_q[t_rd_q];

  always_comb begin
    err_cause = CAUSE_NONE;
    if (read_err_q) begin
      err_cause = CAUSE_AXI_READ;
    end else if (wb_err_q) begin
      err_cause = CAUSE_AXI_WRITE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rd_q    <= '0;
      t_wr_q    <= '0;
      t_count_q <= '0;
    end else begin
      if (finish) begin
        t_wr_q <= t_wr_q + tptr_t'(1);
      end
      if (track_pop) begin
        t_rd_q <= t_rd_q + tptr_t'(1);
      end
      t_count_q <= t_count_q + tcount_t'(finish) - tcount_t'(track_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      track_seq_q[t_wr_q]   <= st_seq_q;
      track_cause_q[t_wr_q] <= err_cause;
    end
  end

  // HARQ release once the stream and its write-back are over
  assign rel_valid = finish && !st_enc_q;
  assign rel_proc  = st_proc_q;
  assign rel_ok    = !abort_any && !wb_err_q && !read_err_q && !length_err_q;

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
  assign data_error       = read_err_now || (wb_state_q == W_WAIT && wb_done && wb_err);
  assign data_error_write = !read_err_now;
  assign data_error_ring  = st_ring_q;

endmodule
