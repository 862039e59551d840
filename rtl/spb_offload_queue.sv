// =============================================================================
// spb_offload_queue.sv : Offload job queue, length check and issue
// =============================================================================

// Jobs leave the queue in acceptance order after their length check. A good
// decode job locks its HARQ process before it enters the core and starts its
// stream. A job that fails a check enters the core as a failed job, and one
// with a good copy is then ended by a lone abort beat on the LLR port.
module spb_offload_queue
  import spb_pkg::*;
#(
  parameter int JOB_DEPTH = 4,
  parameter int LEN_W     = 16,
  parameter int ERASED_W  = 6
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

  // Decoder core
  output logic              core_job_valid,
  input  logic              core_job_ready,
  output spb_job_t          core_job,
  output spb_prof_hdr_t     core_job_hdr,
  output spb_prof_derived_t core_job_derived,
  input  logic              core_llr_ready,

  // Stream start and the head job
  input  logic                              stream_busy,
  input  logic                              track_room,
  output logic                              stream_start,
  output spb_job_t                          head_job,
  output spb_prof_hdr_t                     head_hdr,
  output spb_prof_derived_t                 head_derived,
  output logic              [   AXI_AW-1:0] head_in_addr,
  output logic              [    LEN_W-1:0] head_length,
  output logic              [   AXI_AW-1:0] head_harq_addr,
  output logic              [LLR_CNT_W-1:0] head_code,
  output logic                              head_erase,
  output logic                              head_marked,
  output logic                              head_failed,
  output logic                              lone,
  output spb_cause_e                        lone_cause,

  // Aborts of queued jobs, and check failures by sequence number
  input  logic             mark_valid,
  input  logic [SEQ_W-1:0] abort_seq,
  output logic             abort_failed,

  // HARQ erasure of the result taken
  input  logic [ERASED_W-1:0] res_seq,
  output logic                res_erased
);

  localparam int QW = $clog2(JOB_DEPTH);

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = 4'd8;

  typedef logic [LLR_CNT_W-1:0] count_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [QW-1:0] qptr_t;
  typedef logic [QW:0] qcount_t;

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
  logic       fail_now;
  spb_cause_e fail_now_cause;

  assign core_job_fire = core_job_valid && core_job_ready;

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
          end else if (!stream_busy && track_room) begin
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
                         || (state_q == H_FAILED && (!head.job.copy_ok || !stream_busy));
  assign core_job         = head.job;
  assign core_job_hdr     = head.hdr;
  assign core_job_derived = head.derived;

  // ---------------------------------------------------------------------------
  // Abort marks
  // ---------------------------------------------------------------------------
  always_comb begin
    mark = '0;
    for (int i = 0; i < JOB_DEPTH; i++) begin
      if (mark_valid && qcount_t'(from_head(
              qptr_t'(unsigned'(i)), q_rd_q
          )) < q_count_q && queue_q[i].job.seq == abort_seq) begin
        mark[i] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head job to the stream
  // ---------------------------------------------------------------------------
  assign stream_start   = state_q == H_ISSUE && core_job_fire;
  assign head_job       = head.job;
  assign head_hdr       = head.hdr;
  assign head_derived   = head.derived;
  assign head_in_addr   = head.in_addr;
  assign head_length    = head.length;
  assign head_harq_addr = head.harq_addr;
  assign head_code      = code_q;
  assign head_erase     = erase_q;
  assign head_failed    = state_q == H_FAILED;
  assign lone           = state_q == H_LONE;
  assign lone_cause     = fail_cause_q;

  // ---------------------------------------------------------------------------
  // HARQ erasure and check failures by job
  // ---------------------------------------------------------------------------
  // Jobs in flight are at most four rings of 16, so the low sequence bits name
  // one job.
  logic [(1 << ERASED_W)-1:0] erased_q;
  logic [(1 << ERASED_W)-1:0] failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= '0;
      failed_q <= '0;
    end else if (core_job_fire) begin
      erased_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_ISSUE && erase_q;
      failed_q[head.job.seq[ERASED_W-1:0]] <= state_q == H_FAILED;
    end
  end

  assign res_erased   = erased_q[res_seq];
  assign abort_failed = failed_q[abort_seq[ERASED_W-1:0]];

endmodule
