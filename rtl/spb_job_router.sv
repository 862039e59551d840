// =============================================================================
// spb_job_router.sv : jobs to decoder core or encoder, results in order
// =============================================================================

// Jobs arrive in acceptance order and go to the engine of their op. Every job
// whose copy is good carries exactly one stream, and streams come in job order,
// so a queue of stream owners steers each beat. A queue of ops puts the two
// engines' results back into acceptance order.
module spb_job_router
  import spb_pkg::*;
#(
  parameter int ORDER_DEPTH  = 16,
  parameter int STREAM_DEPTH = 4
) (
  input logic clk,
  input logic rst_n,

  // Jobs from the I/O block
  input  logic              core_job_valid,
  output logic              core_job_ready,
  input  spb_job_t          core_job,
  input  spb_prof_hdr_t     core_job_hdr,
  input  spb_prof_derived_t core_job_derived,

  // LLRs or information bytes
  input  logic                                      core_llr_valid,
  output logic                                      core_llr_ready,
  input  logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  input  logic                                      core_llr_last,
  input  logic                                      core_llr_abort,
  input  spb_cause_e                                core_llr_cause,

  // Results in acceptance order
  output logic                        core_res_valid,
  input  logic                        core_res_ready,
  output spb_job_t                    core_res_job,
  output spb_status_e                 core_res_status,
  output logic        [   ITER_W-1:0] core_res_iters,
  output spb_cause_e                  core_res_cause,
  output logic        [LLR_CNT_W-1:0] core_res_bits,
  output logic                        core_out_valid,
  input  logic                        core_out_ready,
  output logic        [  AXIS_DW-1:0] core_out_data,
  output logic                        core_out_last,

  // Software aborts by sequence number
  input logic             core_abort_valid,
  input logic [SEQ_W-1:0] core_abort_seq,

  // Decoder core
  output logic                                             dec_job_valid,
  input  logic                                             dec_job_ready,
  output spb_job_t                                         dec_job,
  output spb_prof_hdr_t                                    dec_job_hdr,
  output spb_prof_derived_t                                dec_job_der,
  output logic                                             dec_llr_valid,
  input  logic                                             dec_llr_ready,
  output logic              [LLRS_PER_BEAT-1:0][LLR_W-1:0] dec_llr_data,
  output logic                                             dec_llr_last,
  output logic                                             dec_llr_abort,
  output spb_cause_e                                       dec_llr_cause,
  output logic                                             dec_abort_valid,
  output logic              [        SEQ_W-1:0]            dec_abort_seq,
  input  logic                                             dec_res_valid,
  output logic                                             dec_res_ready,
  input  spb_job_t                                         dec_res_job,
  input  spb_status_e                                      dec_res_status,
  input  logic              [       ITER_W-1:0]            dec_res_iters,
  input  spb_cause_e                                       dec_res_cause,
  input  logic              [    LLR_CNT_W-1:0]            dec_res_info_bits,
  input  logic                                             dec_bits_valid,
  output logic                                             dec_bits_ready,
  input  logic              [      AXIS_DW-1:0]            dec_bits_data,
  input  logic                                             dec_bits_last,

  // Encoder
  output logic                           enc_job_valid,
  input  logic                           enc_job_ready,
  output spb_job_t                       enc_job,
  output spb_prof_hdr_t                  enc_job_hdr,
  output spb_prof_derived_t              enc_job_derived,
  output logic                           enc_info_valid,
  input  logic                           enc_info_ready,
  output logic              [AXI_DW-1:0] enc_info_data,
  output logic                           enc_info_last,
  input  logic                           enc_cw_valid,
  output logic                           enc_cw_ready,
  input  logic              [AXI_DW-1:0] enc_cw_data,
  input  logic                           enc_cw_last,
  input  logic                           enc_done_valid,
  output logic                           enc_done_ready,
  input  spb_cpl_t                       enc_done_cpl
);

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = FIELD_M_W'(unsigned'(8));

  // Stream owner: the op, and whether the stream is dropped because the
  // encoder refuses the job without reading its input
  typedef struct packed {
    spb_op_e op;
    logic    drop;
  } stream_owner_t;

  typedef enum logic [1:0] {
    MG_IDLE,
    MG_RES,
    MG_DEC_DATA,
    MG_ENC_DATA
  } merge_state_e;

  // ---------------------------------------------------------------------------
  // Dispatch by op
  // ---------------------------------------------------------------------------
  logic          is_encode;
  logic          enc_refused;
  logic          room;
  logic          job_fire;
  logic          order_push_ready;
  logic          order_valid;
  logic          order_pop;
  spb_op_e       order_op;
  logic          stream_push_ready;
  logic          stream_valid;
  logic          stream_pop;
  stream_owner_t stream_push;
  stream_owner_t stream_head;

  logic          dec_load;
  logic          dec_free;

  // The job fields are read only under core_job_valid, so that core_job_ready
  // is known while no job is offered and the fields are still unknown. An idle
  // ready then shows the room for a decode job with a copy.
  assign is_encode   = core_job_valid && core_job.op == OP_ENCODE;
  assign enc_refused = !core_job.copy_ok || !core_job_hdr.encodable;
  assign room        = order_push_ready && (stream_push_ready || (core_job_valid && !core_job.copy_ok));

  assign enc_job_valid   = core_job_valid && is_encode && room;
  assign enc_job         = core_job;
  assign enc_job_hdr     = core_job_hdr;
  assign enc_job_derived = core_job_derived;
  assign core_job_ready  = room && (is_encode ? enc_job_ready : dec_free);
  assign job_fire        = core_job_valid && core_job_ready;
  assign dec_load        = job_fire && !is_encode;

  // ---------------------------------------------------------------------------
  // Decoder job register
  // ---------------------------------------------------------------------------
  // The frame table derives its page count from the header in the cycle it
  // takes a job, so the job is registered here to keep that add off the path
  // from the I/O queue. A software abort that meets the job in this register
  // is kept and repeated to the core while the job is offered, which the
  // frame table then sees beside the job, as if the abort had come then. The
  // job is held back in a cycle with a new abort to pass on.
  logic              dec_full_q;
  logic              dec_aborted_q;
  spb_job_t          dec_job_q;
  spb_prof_hdr_t     dec_hdr_q;
  spb_prof_derived_t dec_der_q;
  logic              dec_fire;
  logic              dec_abort_hit;
  logic              dec_abort_repeat;

  assign dec_fire         = dec_job_valid && dec_job_ready;
  assign dec_free         = !dec_full_q || dec_fire;
  assign dec_abort_hit    = core_abort_valid && (core_abort_seq == dec_job_q.seq);
  assign dec_abort_repeat = dec_full_q && dec_aborted_q && !core_abort_valid;

  assign dec_job_valid = dec_full_q && !(dec_aborted_q && core_abort_valid);
  assign dec_job       = dec_job_q;
  assign dec_job_hdr   = dec_hdr_q;
  assign dec_job_der   = dec_der_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_full_q    <= 1'b0;
      dec_aborted_q <= 1'b0;
    end else if (dec_load) begin
      dec_full_q    <= 1'b1;
      dec_aborted_q <= core_abort_valid && (core_abort_seq == core_job.seq);
    end else if (dec_fire) begin
      dec_full_q    <= 1'b0;
      dec_aborted_q <= 1'b0;
    end else if (dec_full_q && dec_abort_hit) begin
      dec_aborted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load) begin
      dec_job_q <= core_job;
      dec_hdr_q <= core_job_hdr;
      dec_der_q <= core_job_derived;
    end
  end

  spb_core_fifo #(
    .T    (spb_op_e),
    .DEPTH(ORDER_DEPTH)
  ) u_order (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(job_fire),
    .push_ready(order_push_ready),
    .push_data (core_job.op),
    .pop_valid (order_valid),
    .pop_ready (order_pop),
    .pop_data  (order_op)
  );

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  localparam int STREAM_CW = $clog2(STREAM_DEPTH + 1);

  logic                 to_dec;
  logic                 to_enc;
  logic                 to_sink;
  logic                 enc_llr_valid;
  logic                 enc_llr_ready;
  logic                 stream_push_fire;
  logic [STREAM_CW-1:0] stream_count_q;
  logic [STREAM_CW-1:0] dec_ahead_q;
  logic                 dec_stream_held;

  assign stream_push_fire = job_fire && core_job.copy_ok;
  assign stream_push.op   = core_job.op;
  assign stream_push.drop = is_encode && !core_job_hdr.encodable;

  spb_core_fifo #(
    .T    (stream_owner_t),
    .DEPTH(STREAM_DEPTH)
  ) u_streams (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(stream_push_fire),
    .push_ready(stream_push_ready),
    .push_data (stream_push),
    .pop_valid (stream_valid),
    .pop_ready (stream_pop),
    .pop_data  (stream_head)
  );

  assign to_dec  = stream_valid && stream_head.op == OP_DECODE && !dec_stream_held;
  assign to_enc  = stream_valid && stream_head.op == OP_ENCODE && !stream_head.drop;
  assign to_sink = stream_valid && stream_head.op == OP_ENCODE && stream_head.drop;

  assign dec_llr_valid  = core_llr_valid && to_dec;
  assign dec_llr_data   = core_llr_data;
  assign dec_llr_last   = core_llr_last;
  assign dec_llr_abort  = core_llr_abort;
  assign dec_llr_cause  = core_llr_cause;
  assign enc_llr_valid  = core_llr_valid && to_enc;
  assign core_llr_ready = (to_dec && dec_llr_ready) || (to_enc && enc_llr_ready) || to_sink;

  // An abort beat always carries the last flag
  assign stream_pop = core_llr_valid && core_llr_ready && core_llr_last;

  // Streams ahead of the held job's
  // The stream of the job in the decoder job register is held back until the
  // core has the job, so the streams queued before it are counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_count_q <= '0;
      dec_ahead_q    <= '0;
    end else begin
      stream_count_q <= stream_count_q + STREAM_CW'(stream_push_fire) - STREAM_CW'(stream_pop);
      if (dec_load) begin
        dec_ahead_q <= stream_count_q - STREAM_CW'(stream_pop);
      end else if (stream_pop && dec_ahead_q != '0) begin
        dec_ahead_q <= dec_ahead_q - STREAM_CW'(1'b1);
      end
    end
  end

  assign dec_stream_held = dec_full_q && dec_job_q.copy_ok && dec_ahead_q == '0;

  // ---------------------------------------------------------------------------
  // Encoder side
  // ---------------------------------------------------------------------------
  logic                 enc_abort_hit;
  logic                 enc_res_valid;
  logic                 enc_res_ready;
  spb_job_t             enc_res_job;
  spb_status_e          enc_res_status;
  spb_cause_e           enc_res_cause;
  logic [LLR_CNT_W-1:0] enc_res_bits;
  logic                 enc_out_valid;
  logic                 enc_out_ready;
  logic [AXIS_DW-1:0]   enc_out_data;
  logic                 enc_out_last;

  spb_router_enc u_enc (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (enc_job_valid && enc_job_ready),
    .start_job    (core_job),
    .start_refused(enc_refused),
    .start_gf256  (core_job_hdr.m == FIELD_GF256),
    .start_k      (core_job_derived.k),
    .start_sent   (core_job_hdr.n - core_job_hdr.punct[core_job.rv]),
    .llr_valid    (enc_llr_valid),
    .llr_ready    (enc_llr_ready),
    .llr_data     (core_llr_data),
    .llr_last     (core_llr_last),
    .llr_abort    (core_llr_abort),
    .llr_cause    (core_llr_cause),
    .abort_valid  (core_abort_valid),
    .abort_seq    (core_abort_seq),
    .abort_hit    (enc_abort_hit),
    .res_valid    (enc_res_valid),
    .res_ready    (enc_res_ready),
    .res_job      (enc_res_job),
    .res_status   (enc_res_status),
    .res_cause    (enc_res_cause),
    .res_bits     (enc_res_bits),
    .out_valid    (enc_out_valid),
    .out_ready    (enc_out_ready),
    .out_data     (enc_out_data),
    .out_last     (enc_out_last),
    .info_valid   (enc_info_valid),
    .info_ready   (enc_info_ready),
    .info_data    (enc_info_data),
    .info_last    (enc_info_last),
    .cw_valid     (enc_cw_valid),
    .cw_ready     (enc_cw_ready),
    .cw_data      (enc_cw_data),
    .cw_last      (enc_cw_last),
    .done_valid   (enc_done_valid),
    .done_ready   (enc_done_ready),
    .done_cpl     (enc_done_cpl)
  );

  // Aborts of encode jobs stop at the encoder side
  assign dec_abort_valid = (core_abort_valid && !enc_abort_hit) || dec_abort_repeat;
  assign dec_abort_seq   = core_abort_valid ? core_abort_seq : dec_job_q.seq;

  // ---------------------------------------------------------------------------
  // Results in acceptance order
  // ---------------------------------------------------------------------------
  merge_state_e state_q;
  logic         dec_take;
  logic         enc_take;
  logic         dec_res_fire;
  logic         enc_res_fire;
  logic         res_data_q;
  logic         out_fire;

  assign dec_take      = state_q == MG_IDLE && order_valid && order_op == OP_DECODE;
  assign enc_take      = state_q == MG_IDLE && order_valid && order_op == OP_ENCODE;
  assign dec_res_ready = dec_take;
  assign enc_res_ready = enc_take;
  assign dec_res_fire  = dec_res_valid && dec_take;
  assign enc_res_fire  = enc_res_valid && enc_take;
  assign out_fire      = core_out_valid && core_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MG_IDLE;
    end else begin
      case (state_q)
        MG_IDLE: begin
          if (dec_res_fire || enc_res_fire) begin
            state_q <= MG_RES;
          end
        end
        MG_RES: begin
          if (core_res_ready) begin
            if (!res_data_q) begin
              state_q <= MG_IDLE;
            end else if (core_res_job.op == OP_ENCODE) begin
              state_q <= MG_ENC_DATA;
            end else begin
              state_q <= MG_DEC_DATA;
            end
          end
        end
        MG_DEC_DATA, MG_ENC_DATA: begin
          if (out_fire && core_out_last) begin
            state_q <= MG_IDLE;
          end
        end
        default: begin
          state_q <= MG_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (dec_res_fire) begin
      core_res_job    <= dec_res_job;
      core_res_status <= dec_res_status;
      core_res_iters  <= dec_res_iters;
      core_res_cause  <= dec_res_cause;
      core_res_bits   <= dec_res_info_bits;
      res_data_q      <= dec_res_status == ST_CONVERGED || dec_res_status == ST_FAILED;
    end else if (enc_res_fire) begin
      core_res_job    <= enc_res_job;
      core_res_status <= enc_res_status;
      core_res_iters  <= '0;
      core_res_cause  <= enc_res_cause;
      core_res_bits   <= enc_res_bits;
      res_data_q      <= enc_res_status == ST_CONVERGED;
    end
  end

  assign core_res_valid = state_q == MG_RES;
  assign order_pop      = (state_q == MG_RES && core_res_ready && !res_data_q)
                       || ((state_q == MG_DEC_DATA || state_q == MG_ENC_DATA) && out_fire && core_out_last);

  // Output beats of the job whose record was taken
  assign core_out_valid = (state_q == MG_DEC_DATA && dec_bits_valid) || (state_q == MG_ENC_DATA && enc_out_valid);
  assign core_out_data  = state_q == MG_ENC_DATA ? enc_out_data : dec_bits_data;
  assign core_out_last  = state_q == MG_ENC_DATA ? enc_out_last : dec_bits_last;
  assign dec_bits_ready = state_q == MG_DEC_DATA && core_out_ready;
  assign enc_out_ready  = state_q == MG_ENC_DATA && core_out_ready;

endmodule
