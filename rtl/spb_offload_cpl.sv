// =============================================================================
// spb_offload_cpl.sv : Offload results, output writes and completions
// =============================================================================

// Results leave the core in acceptance order. A result waits until its stream
// outcome is in, then its output data is written and it waits in the completion
// queue for its write response while later results go ahead with their own
// writes. Completions leave that queue in order, each after its own response,
// so every write of a job has its response before the completion goes to the
// ring. An AXI error on the job's data, or a software abort that arrives before
// the completion leaves, turns a converged or failed result into ABORTED.
module spb_offload_cpl
  import spb_pkg::*;
#(
  parameter int LEN_W = 16
) (
  input logic clk,
  input logic rst_n,

  // Output addresses by sequence number, written at acceptance
  input logic              acc_push,
  input logic [ SEQ_W-1:0] acc_seq,
  input logic [AXI_AW-1:0] acc_out_addr,

  // Results from the decoder core
  input  logic                        core_res_valid,
  output logic                        core_res_ready,
  input  spb_job_t                    core_res_job,
  input  spb_status_e                 core_res_status,
  input  logic        [   ITER_W-1:0] core_res_iters,
  input  spb_cause_e                  core_res_cause,
  input  logic        [LLR_CNT_W-1:0] core_res_bits,
  input  logic                        res_erased,
  input  logic                        core_out_valid,
  output logic                        core_out_ready,
  input  logic        [  AXIS_DW-1:0] core_out_data,
  input  logic                        core_out_last,

  // Stream outcomes in order, and the oldest outcome still owed
  input  logic                   track_valid,
  input  logic       [SEQ_W-1:0] track_seq,
  input  spb_cause_e             track_cause,
  output logic                   track_pop,
  input  logic                   stream_active,
  input  logic       [SEQ_W-1:0] stream_seq,

  // Output writes
  output logic               out_cmd_valid,
  input  logic               out_cmd_ready,
  output logic [ AXI_AW-1:0] out_cmd_addr,
  output logic [  LEN_W-1:0] out_cmd_len,
  output logic               out_valid,
  input  logic               out_ready,
  output logic [AXIS_DW-1:0] out_data,
  input  logic               out_done,
  input  logic               out_err,

  // Software aborts of jobs whose completion has not left
  input logic             abort_valid,
  input logic [SEQ_W-1:0] abort_seq,

  // Completions in acceptance order
  output logic     cpl_valid,
  output spb_cpl_t cpl,

  output logic res_taken,
  output logic write_error
);

  localparam int TAB_W = 6;
  localparam int TABLE = 1 << TAB_W;
  localparam int LINE_W = AXI_AW - 4;
  localparam int TAIL_W = $clog2(AXIS_DW);
  localparam int PEND_DEPTH = 4;
  localparam int PW = $clog2(PEND_DEPTH);

  typedef logic [AXIS_DW-1:0] beat_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [PW-1:0] pptr_t;
  typedef logic [PW:0] pcount_t;

  typedef enum logic [2:0] {
    R_IDLE,
    R_CHECK,
    R_CMD,
    R_DATA,
    R_DRAIN,
    R_PUSH
  } res_state_e;

  typedef struct packed {
    spb_cpl_t cpl;
    logic     written;
  } pend_t;

  // ---------------------------------------------------------------------------
  // Output address table
  // ---------------------------------------------------------------------------
  // Jobs in flight are at most four rings of 16, so the low six bits of the
  // sequence number name one job.
  logic [TABLE-1:0][LINE_W-1:0] out_line_q;

  always_ff @(posedge clk) begin
    if (acc_push) begin
      out_line_q[acc_seq[TAB_W-1:0]] <= acc_out_addr[AXI_AW-1:4];
    end
  end

  // ---------------------------------------------------------------------------
  // Software abort marks
  // ---------------------------------------------------------------------------
  // A result can leave the core before an abort reaches it there, and its
  // status stays open until its completion leaves the queue below, so every
  // abort is also kept here by sequence number.
  logic [TABLE-1:0] abort_mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_mark_q <= '0;
    end else begin
      if (acc_push) begin
        abort_mark_q[acc_seq[TAB_W-1:0]] <= 1'b0;
      end
      if (abort_valid) begin
        abort_mark_q[abort_seq[TAB_W-1:0]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  res_state_e        state_q;
  spb_cpl_t          res_q;
  logic [TAIL_W-1:0] tail_q;
  logic              res_fire;
  logic              waiting;
  logic              has_data;
  logic              track_hit;
  logic              write_data;
  logic              written_q;
  logic              pend_push;
  logic              pend_room;

  assign waiting        = stream_active && stream_seq == core_res_job.seq;
  assign core_res_ready = state_q == R_IDLE && !waiting && pend_room;
  assign res_fire       = core_res_valid && core_res_ready;
  assign res_taken      = res_fire;
  assign has_data       = res_q.status == ST_CONVERGED || res_q.status == ST_FAILED;
  assign track_hit      = track_valid && track_seq == res_q.seq;
  assign track_pop      = state_q == R_CHECK && track_hit;
  assign write_data     = has_data && !(track_hit && track_cause != CAUSE_NONE);
  assign pend_push      = state_q == R_PUSH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (res_fire) begin
            state_q <= R_CHECK;
          end
        end
        R_CHECK: begin
          if (!has_data) begin
            state_q <= R_PUSH;
          end else if (write_data) begin
            state_q <= R_CMD;
          end else begin
            state_q <= R_DRAIN;
          end
        end
        R_CMD: begin
          if (out_cmd_ready) begin
            state_q <= R_DATA;
          end
        end
        R_DATA: begin
          if (core_out_valid && out_ready && core_out_last) begin
            state_q <= R_PUSH;
          end
        end
        R_DRAIN: begin
          if (core_out_valid && core_out_last) begin
            state_q <= R_PUSH;
          end
        end
        R_PUSH: begin
          state_q <= R_IDLE;
        end
        default: begin
          state_q <= R_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_q     <= '0;
      written_q <= 1'b0;
    end else begin
      if (res_fire) begin
        res_q.seq         <= core_res_job.seq;
        res_q.ring        <= core_res_job.ring;
        res_q.tag         <= core_res_job.tag;
        res_q.status      <= core_res_status;
        res_q.iters       <= core_res_iters;
        res_q.gen         <= core_res_job.gen;
        res_q.cause       <= core_res_cause;
        res_q.harq_erased <= res_erased && (core_res_status == ST_CONVERGED || core_res_status == ST_FAILED);
        res_q.op          <= core_res_job.op;
        res_q.slot        <= core_res_job.slot;
        written_q         <= 1'b0;
      end
      if (state_q == R_CHECK && has_data && !write_data) begin
        res_q.status      <= ST_ABORTED;
        res_q.cause       <= track_cause;
        res_q.iters       <= '0;
        res_q.harq_erased <= 1'b0;
      end
      if (state_q == R_CHECK && write_data) begin
        written_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_fire) begin
      tail_q       <= core_res_bits[TAIL_W-1:0];
      out_cmd_addr <= {out_line_q[core_res_job.seq[TAB_W-1:0]], 4'b0000};
      out_cmd_len  <= (len_t'(core_res_bits) + len_t'(7)) >> 3;
    end
  end

  // ---------------------------------------------------------------------------
  // Output data
  // ---------------------------------------------------------------------------
  assign out_cmd_valid  = state_q == R_CMD;
  assign out_valid      = state_q == R_DATA && core_out_valid;
  assign core_out_ready = (state_q == R_DATA && out_ready) || state_q == R_DRAIN;
  assign out_data       = (core_out_last && tail_q != '0)
                        ? core_out_data & ((beat_t'(1) << tail_q) - beat_t'(1)) : core_out_data;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  // Output writes end in command order. A response can arrive before its
  // result reaches the head of the completion queue, so responses wait here.
  // Every write still owed a response holds a completion queue entry or the
  // result stage, so PEND_DEPTH entries never overflow.
  logic [PEND_DEPTH-1:0] rsp_err_q;
  pptr_t                 rsp_wr_q;
  pptr_t                 rsp_rd_q;
  pcount_t               rsp_count_q;
  logic                  rsp_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_err_q   <= '0;
      rsp_wr_q    <= '0;
      rsp_rd_q    <= '0;
      rsp_count_q <= '0;
    end else begin
      if (out_done) begin
        rsp_err_q[rsp_wr_q] <= out_err;
        rsp_wr_q            <= rsp_wr_q + pptr_t'(1);
      end
      if (rsp_pop) begin
        rsp_rd_q <= rsp_rd_q + pptr_t'(1);
      end
      rsp_count_q <= rsp_count_q + pcount_t'(out_done) - pcount_t'(rsp_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------------
  pend_t   [PEND_DEPTH-1:0] pend_q;
  pptr_t                    pend_wr_q;
  pptr_t                    pend_rd_q;
  pcount_t                  pend_count_q;
  pend_t                    pend_head;
  logic                     pend_pop;
  logic                     head_err;
  logic                     head_abort;
  logic                     cpl_valid_q;
  logic                     write_error_q;
  spb_cpl_t                 cpl_q;

  // The result stage holds at most one more result, taken only with a free
  // entry.
  assign pend_room = pend_count_q != pcount_t'(PEND_DEPTH);
  assign pend_head = pend_q[pend_rd_q];
  assign pend_pop  = pend_count_q != '0 && (!pend_head.written || rsp_count_q != '0);
  assign rsp_pop   = pend_pop && pend_head.written;
  assign head_err  = pend_head.written && rsp_err_q[rsp_rd_q];

  // Only a converged or failed result is still open to an abort
  assign head_abort = (pend_head.cpl.status == ST_CONVERGED || pend_head.cpl.status == ST_FAILED)
                   && (abort_mark_q[pend_head.cpl.seq[TAB_W-1:0]]
                       || (abort_valid && abort_seq == pend_head.cpl.seq));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr_q    <= '0;
      pend_rd_q    <= '0;
      pend_count_q <= '0;
    end else begin
      if (pend_push) begin
        pend_wr_q <= pend_wr_q + pptr_t'(1);
      end
      if (pend_pop) begin
        pend_rd_q <= pend_rd_q + pptr_t'(1);
      end
      pend_count_q <= pend_count_q + pcount_t'(pend_push) - pcount_t'(pend_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pend_push) begin
      pend_q[pend_wr_q].cpl     <= res_q;
      pend_q[pend_wr_q].written <= written_q;
    end
  end

  // Final status: an AXI error, then a software abort, ends a job with data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q   <= 1'b0;
      write_error_q <= 1'b0;
      cpl_q         <= '0;
    end else begin
      cpl_valid_q   <= pend_pop;
      write_error_q <= pend_pop && head_err;
      if (pend_pop) begin
        cpl_q <= pend_head.cpl;
        if (head_err || head_abort) begin
          cpl_q.status      <= ST_ABORTED;
          cpl_q.cause       <= head_err ? CAUSE_AXI_WRITE : CAUSE_SW_ABORT;
          cpl_q.iters       <= '0;
          cpl_q.harq_erased <= 1'b0;
        end
      end
    end
  end

  assign cpl_valid   = cpl_valid_q;
  assign cpl         = cpl_q;
  assign write_error = write_error_q;

endmodule
