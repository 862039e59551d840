// =============================================================================
// spb_offload_cpl.sv : Offload results, output writes and completions
// =============================================================================

// Results leave the core in acceptance order and are finished one at a time.
// A result waits until its stream has ended, so every write of the job has
// its response before the completion goes to the ring. An AXI error on the
// job's data turns a converged or failed result into ABORTED.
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

  // Stream outcomes in order, and the stream still running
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

  typedef logic [AXIS_DW-1:0] beat_t;
  typedef logic [LEN_W-1:0] len_t;

  typedef enum logic [2:0] {
    R_IDLE,
    R_CHECK,
    R_CMD,
    R_DATA,
    R_DRAIN,
    R_WAIT,
    R_DONE
  } res_state_e;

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
  // Result
  // ---------------------------------------------------------------------------
  res_state_e        state_q;
  spb_cpl_t          cpl_q;
  logic [TAIL_W-1:0] tail_q;
  logic              res_fire;
  logic              waiting;
  logic              has_data;
  logic              track_hit;
  logic              write_data;

  assign waiting        = stream_active && stream_seq == core_res_job.seq;
  assign core_res_ready = state_q == R_IDLE && !waiting;
  assign res_fire       = core_res_valid && core_res_ready;
  assign res_taken      = res_fire;
  assign has_data       = cpl_q.status == ST_CONVERGED || cpl_q.status == ST_FAILED;
  assign track_hit      = track_valid && track_seq == cpl_q.seq;
  assign track_pop      = state_q == R_CHECK && track_hit;
  assign write_data     = has_data && !(track_hit && track_cause != CAUSE_NONE);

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
            state_q <= R_DONE;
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
            state_q <= R_WAIT;
          end
        end
        R_DRAIN: begin
          if (core_out_valid && core_out_last) begin
            state_q <= R_DONE;
          end
        end
        R_WAIT: begin
          if (out_done) begin
            state_q <= R_DONE;
          end
        end
        R_DONE: begin
          state_q <= R_IDLE;
        end
        default: begin
          state_q <= R_IDLE;
        end
      endcase
    end
  end

  // Final status: an AXI error aborts a job whose result was otherwise final
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '0;
    end else begin
      if (res_fire) begin
        cpl_q.seq         <= core_res_job.seq;
        cpl_q.ring        <= core_res_job.ring;
        cpl_q.tag         <= core_res_job.tag;
        cpl_q.status      <= core_res_status;
        cpl_q.iters       <= core_res_iters;
        cpl_q.gen         <= core_res_job.gen;
        cpl_q.cause       <= core_res_cause;
        cpl_q.harq_erased <= res_erased && (core_res_status == ST_CONVERGED || core_res_status == ST_FAILED);
        cpl_q.op          <= core_res_job.op;
        cpl_q.slot        <= core_res_job.slot;
      end
      if (state_q == R_CHECK && has_data && !write_data) begin
        cpl_q.status      <= ST_ABORTED;
        cpl_q.cause       <= track_cause;
        cpl_q.iters       <= '0;
        cpl_q.harq_erased <= 1'b0;
      end
      if (state_q == R_WAIT && out_done && out_err) begin
        cpl_q.status      <= ST_ABORTED;
        cpl_q.cause       <= CAUSE_AXI_WRITE;
        cpl_q.iters       <= '0;
        cpl_q.harq_erased <= 1'b0;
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

  assign cpl_valid   = state_q == R_DONE;
  assign cpl         = cpl_q;
  assign write_error = state_q == R_WAIT && out_done && out_err;

endmodule
