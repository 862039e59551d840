// =============================================================================
// tb_dec_standin.sv : behavioural decoder core for the router testbench
// =============================================================================

// Takes jobs and their LLR streams in order and answers every job in order
// after a random delay. A converged or failed job returns its own stream,
// each beat XORed with its sequence number, so that the testbench sees which
// beats reached which job. Even sequence numbers converge, odd ones fail.
module tb_dec_standin
  import spb_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  input  logic                                job_valid,
  output logic                                job_ready,
  input  spb_job_t                            job,

  input  logic                                llr_valid,
  output logic                                llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                llr_last,
  input  logic                                llr_abort,
  input  spb_cause_e                          llr_cause,

  input  logic                                abort_valid,
  input  logic [SEQ_W-1:0]                    abort_seq,

  output logic                                res_valid,
  input  logic                                res_ready,
  output spb_job_t                            res_job,
  output spb_status_e                         res_status,
  output logic [ITER_W-1:0]                   res_iters,
  output spb_cause_e                          res_cause,
  output logic [LLR_CNT_W-1:0]                res_info_bits,

  output logic                                bits_valid,
  input  logic                                bits_ready,
  output logic [AXIS_DW-1:0]                  bits_data,
  output logic                                bits_last,

  output logic [7:0]                          error_code
);

  localparam int DEPTH     = 8;
  localparam int MAX_BEATS = 64;

  int unsigned stall_percent;
  int unsigned latency_max;

  initial begin
    if (!$value$plusargs("eng_bp=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("eng_lat=%d", latency_max)) latency_max = 10;
  end

  function automatic bit roll(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs held
  // ---------------------------------------------------------------------------
  spb_job_t         jobs_q      [DEPTH];
  logic [63:0]      beats_q     [DEPTH][MAX_BEATS];
  int               count_beats [DEPTH];
  bit               ended_q     [DEPTH];
  bit               cut_q       [DEPTH];
  spb_cause_e       cut_cause_q [DEPTH];
  bit               killed_q    [DEPTH];
  int               head_q;
  int               tail_q;
  int               count_q;
  int               streams_q   [DEPTH];
  int               s_head_q;
  int               s_tail_q;
  int               s_count_q;

  typedef enum int {
    R_IDLE,
    R_WAIT,
    R_RES,
    R_BITS
  } phase_e;

  phase_e phase_q;
  int     delay_q;
  int     out_q;
  int     out_count_q;
  bit     job_ready_q;
  bit     llr_ready_q;
  bit     bits_gap_q;

  assign job_ready = job_ready_q && count_q < DEPTH && s_count_q < DEPTH;
  assign llr_ready = llr_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= 0;
      tail_q      <= 0;
      count_q     <= 0;
      s_head_q    <= 0;
      s_tail_q    <= 0;
      s_count_q   <= 0;
      phase_q     <= R_IDLE;
      res_valid   <= 1'b0;
      error_code  <= '0;
      job_ready_q <= 1'b0;
      llr_ready_q <= 1'b0;
      bits_gap_q  <= 1'b1;
    end else begin
      automatic int tail_now  = tail_q;
      automatic int count_now = count_q;
      automatic int s_count   = s_count_q;
      automatic int s_head    = s_head_q;

      job_ready_q <= !roll(stall_percent);
      llr_ready_q <= !roll(stall_percent);
      bits_gap_q  <= roll(stall_percent);

      // Jobs
      if (job_valid && job_ready) begin
        if (job.op != OP_DECODE) error_code <= 8'd1;
        jobs_q[tail_now]      <= job;
        count_beats[tail_now] <= 0;
        ended_q[tail_now]     <= 1'b0;
        cut_q[tail_now]       <= 1'b0;
        killed_q[tail_now]    <= abort_valid && abort_seq == job.seq;
        if (job.copy_ok) begin
          streams_q[s_tail_q] <= tail_now;
          s_tail_q            <= (s_tail_q + 1) % DEPTH;
          s_count              = s_count + 1;
        end
        tail_q    <= (tail_now + 1) % DEPTH;
        count_now  = count_now + 1;
      end

      // Stream beats
      if (llr_valid && llr_ready) begin
        if (s_count_q == 0) begin
          error_code <= 8'd2;
        end else begin
          automatic int at = streams_q[s_head];
          if (llr_abort) begin
            cut_q[at]       <= 1'b1;
            cut_cause_q[at] <= llr_cause;
          end else if (count_beats[at] < MAX_BEATS) begin
            beats_q[at][count_beats[at]] <= llr_data;
            count_beats[at]              <= count_beats[at] + 1;
          end else begin
            error_code <= 8'd3;
          end
          if (llr_last || llr_abort) begin
            ended_q[at] <= 1'b1;
            s_head_q    <= (s_head + 1) % DEPTH;
            s_count      = s_count - 1;
          end
        end
      end

      // Software aborts of jobs whose result is not yet fixed
      if (abort_valid) begin
        for (int i = 0; i < DEPTH; i++) begin
          automatic int at = (head_q + i) % DEPTH;
          if (i < count_q && jobs_q[at].seq == abort_seq && !(i == 0 && phase_q != R_IDLE)) begin
            killed_q[at] <= 1'b1;
          end
        end
      end

      // Results in order
      case (phase_q)
        R_IDLE: begin
          if (count_q != 0 && (!jobs_q[head_q].copy_ok || ended_q[head_q])) begin
            phase_q <= R_WAIT;
            delay_q <= int'($urandom % (latency_max + 1));
          end
        end
        R_WAIT: begin
          if (delay_q == 0) begin
            automatic spb_job_t j = jobs_q[head_q];
            res_job       <= j;
            res_iters     <= '0;
            res_cause     <= CAUSE_NONE;
            res_info_bits <= '0;
            out_count_q   <= 0;
            if (!j.copy_ok) begin
              res_status <= ST_BAD_PROFILE;
              res_cause  <= j.copy_cause;
            end else if (killed_q[head_q]) begin
              res_status <= ST_ABORTED;
              res_cause  <= CAUSE_SW_ABORT;
            end else if (cut_q[head_q]) begin
              res_status <= ST_ABORTED;
              res_cause  <= cut_cause_q[head_q];
            end else begin
              res_status    <= j.seq[0] ? ST_FAILED : ST_CONVERGED;
              res_iters     <= ITER_W'(j.seq % 63 + 1);
              res_info_bits <= LLR_CNT_W'(count_beats[head_q] * 64);
              out_count_q   <= count_beats[head_q];
            end
            res_valid <= 1'b1;
            phase_q   <= R_RES;
          end else begin
            delay_q <= delay_q - 1;
          end
        end
        R_RES: begin
          if (res_ready) begin
            res_valid <= 1'b0;
            out_q     <= 0;
            if (out_count_q != 0) begin
              phase_q <= R_BITS;
            end else begin
              phase_q   <= R_IDLE;
              head_q    <= (head_q + 1) % DEPTH;
              count_now  = count_now - 1;
            end
          end
        end
        R_BITS: begin
          if (bits_valid && bits_ready) begin
            out_q <= out_q + 1;
            if (bits_last) begin
              phase_q   <= R_IDLE;
              head_q    <= (head_q + 1) % DEPTH;
              count_now  = count_now - 1;
            end
          end
        end
        default: phase_q <= R_IDLE;
      endcase

      count_q   <= count_now;
      s_count_q <= s_count;
    end
  end

  // Beats hold under backpressure, gaps only between beats
  logic bits_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_on_q <= 1'b0;
    end else if (bits_valid && bits_ready) begin
      bits_on_q <= 1'b0;
    end else if (phase_q == R_BITS && !bits_gap_q) begin
      bits_on_q <= 1'b1;
    end
  end

  assign bits_valid = phase_q == R_BITS && bits_on_q;
  assign bits_data  = beats_q[head_q][out_q] ^ {4{res_job.seq}};
  assign bits_last  = out_q == out_count_q - 1;

endmodule
