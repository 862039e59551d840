// =============================================================================
// spb_router_enc.sv : job router encoder side, beats and codeword buffer
// =============================================================================

// The encoder takes one job at a time, so one job record covers the job from
// its start to the moment the router takes its result. An abort beat or a
// software abort marks an encodable job as aborted. The encoder then still
// gets its full count of information beats (padded with zeros) and runs to
// completion, and its codeword is dropped. The record of a marked job reads
// ABORTED with the first cause.
module spb_router_enc
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job taken by the encoder
  input logic                 start,
  input spb_job_t             start_job,
  input logic                 start_refused,
  input logic                 start_gf256,
  input logic     [COL_W-1:0] start_k,
  input logic     [COL_W-1:0] start_sent,

  // Information bytes of the job
  input  logic                                      llr_valid,
  output logic                                      llr_ready,
  input  logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                      llr_last,
  input  logic                                      llr_abort,
  input  spb_cause_e                                llr_cause,

  // Software abort by sequence number
  input  logic             abort_valid,
  input  logic [SEQ_W-1:0] abort_seq,
  output logic             abort_hit,

  // Result record
  output logic                        res_valid,
  input  logic                        res_ready,
  output spb_job_t                    res_job,
  output spb_status_e                 res_status,
  output spb_cause_e                  res_cause,
  output logic        [LLR_CNT_W-1:0] res_bits,

  // Codeword in output beats
  output logic               out_valid,
  input  logic               out_ready,
  output logic [AXIS_DW-1:0] out_data,
  output logic               out_last,

  // Encoder
  output logic                  info_valid,
  input  logic                  info_ready,
  output logic     [AXI_DW-1:0] info_data,
  output logic                  info_last,
  input  logic                  cw_valid,
  output logic                  cw_ready,
  input  logic     [AXI_DW-1:0] cw_data,
  input  logic                  cw_last,
  input  logic                  done_valid,
  output logic                  done_ready,
  input  spb_cpl_t              done_cpl
);

  localparam int BUF_DEPTH = CODE_BITS_MAX / AXI_DW;
  localparam int BUF_AW = $clog2(BUF_DEPTH);
  localparam int WORD_CNT_W = BUF_AW + 1;
  localparam int BEAT_CNT_W = BUF_AW + 2;
  localparam int WORD_SH = $clog2(AXI_DW);
  localparam int BEAT_SH = $clog2(AXIS_DW);

  localparam logic [LLR_CNT_W-1:0] WORD_ROUND = LLR_CNT_W'(AXI_DW - 1);
  localparam logic [LLR_CNT_W-1:0] BEAT_ROUND = LLR_CNT_W'(AXIS_DW - 1);

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_beat_t;
  typedef logic [LLR_CNT_W-1:0] bits_t;
  typedef logic [WORD_CNT_W-1:0] word_cnt_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  typedef enum logic [1:0] {
    CW_FILL,
    CW_FULL,
    CW_DRAIN
  } cw_state_e;

  function automatic bits_t times_m(input logic [COL_W-1:0] symbols, input logic gf256);
    bits_t wide;
    wide = bits_t'(symbols);
    return gf256 ? (wide << 3) : (wide << 2) + (wide << 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Job record
  // ---------------------------------------------------------------------------
  logic             busy_q;
  spb_job_t         job_q;
  logic             refused_q;
  logic             aborted_q;
  spb_cause_e       cause_q;
  logic             gf256_q;
  logic [COL_W-1:0] k_q;
  logic [COL_W-1:0] sent_q;
  logic             size_step1_q;
  logic             size_step2_q;
  bits_t            info_bits_q;
  bits_t            sent_bits_q;
  beat_cnt_t        out_beats_q;
  logic             llr_fire;
  logic             res_fire;

  assign llr_fire = llr_valid && llr_ready;
  assign res_fire = res_valid && res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      size_step1_q <= 1'b0;
      size_step2_q <= 1'b0;
    end else begin
      size_step1_q <= start;
      size_step2_q <= size_step1_q;
      if (start) begin
        busy_q <= 1'b1;
      end else if (res_fire) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Sizes in two steps, one add each
  always_ff @(posedge clk) begin
    if (start) begin
      job_q     <= start_job;
      refused_q <= start_refused;
      gf256_q   <= start_gf256;
      k_q       <= start_k;
      sent_q    <= start_sent;
    end
    if (size_step1_q) begin
      info_bits_q <= times_m(k_q, gf256_q);
      sent_bits_q <= times_m(sent_q, gf256_q);
    end
    if (size_step2_q) begin
      out_beats_q <= beat_cnt_t'((sent_bits_q + BEAT_ROUND) >> BEAT_SH);
    end
  end

  // ---------------------------------------------------------------------------
  // Aborts
  // ---------------------------------------------------------------------------
  // A refused job keeps its BAD_PROFILE status, so an abort of it only stops
  // here and is not passed on to the decoder core.
  assign abort_hit = abort_valid && busy_q && abort_seq == job_q.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (start) begin
      aborted_q <= 1'b0;
    end else if (!refused_q && (abort_hit || (llr_fire && llr_abort))) begin
      aborted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cause_q <= CAUSE_NONE;
    end else if (!refused_q && !aborted_q) begin
      if (llr_fire && llr_abort) begin
        cause_q <= llr_cause;
      end else if (abort_hit) begin
        cause_q <= CAUSE_SW_ABORT;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result record
  // ---------------------------------------------------------------------------
  // The record can still turn ABORTED while it waits. The router takes it in
  // one cycle, and from then on an abort of the job does nothing.
  logic with_data;

  assign res_valid  = busy_q && done_valid;
  assign done_ready = res_ready;
  assign res_job    = job_q;
  assign res_status = aborted_q ? ST_ABORTED : done_cpl.status;
  assign res_cause  = aborted_q ? cause_q : done_cpl.cause;
  assign with_data  = !aborted_q && done_cpl.status == ST_CONVERGED;
  assign res_bits   = with_data ? sent_bits_q : '0;

  // ---------------------------------------------------------------------------
  // Information beats, two input beats per encoder beat
  // ---------------------------------------------------------------------------
  // Input beat 2j is the low half of encoder beat j. Once the input has ended
  // the remaining encoder beats are sent with zeros, which completes the
  // encoder's intake after an abort beat.
  logic      open_q;
  logic      armed_q;
  word_cnt_t words_left_q;
  logic      low_valid_q;
  llr_beat_t low_q;
  logic      info_free;
  logic      beat_take;
  logic      pair_push;
  logic      flush_push;

  assign info_free  = !info_valid || info_ready;
  assign llr_ready  = open_q && armed_q && (!low_valid_q || info_free);
  assign beat_take  = llr_fire && !llr_abort;
  assign pair_push  = beat_take && low_valid_q && words_left_q != '0;
  assign flush_push = !open_q && armed_q && words_left_q != '0 && info_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      armed_q      <= 1'b0;
      words_left_q <= '0;
      low_valid_q  <= 1'b0;
      info_valid   <= 1'b0;
    end else begin
      if (start) begin
        open_q      <= !start_refused;
        armed_q     <= 1'b0;
        low_valid_q <= 1'b0;
      end else begin
        if (llr_fire && (llr_last || llr_abort)) begin
          open_q <= 1'b0;
        end
        if (size_step2_q) begin
          armed_q <= 1'b1;
        end
        if (beat_take && !low_valid_q && words_left_q != '0) begin
          low_valid_q <= 1'b1;
        end else if (pair_push || flush_push) begin
          low_valid_q <= 1'b0;
        end
      end

      if (size_step2_q) begin
        words_left_q <= refused_q ? '0 : word_cnt_t'((info_bits_q + WORD_ROUND) >> WORD_SH);
      end else if (pair_push || flush_push) begin
        words_left_q <= words_left_q - word_cnt_t'(1'b1);
      end

      if (pair_push || flush_push) begin
        info_valid <= 1'b1;
      end else if (info_ready) begin
        info_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !low_valid_q) begin
      low_q <= llr_data;
    end
    if (pair_push) begin
      info_data <= {llr_data, low_q};
    end else if (flush_push) begin
      info_data <= {AXIS_DW'(0), low_valid_q ? low_q : llr_beat_t'(0)};
    end
    if (pair_push || flush_push) begin
      info_last <= words_left_q == word_cnt_t'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Codeword buffer
  // ---------------------------------------------------------------------------
  // One codeword is held until the router has taken its record, then read out
  // or dropped. The encoder waits in its output step while the buffer is busy.
  cw_state_e          cw_state_q;
  logic [BUF_AW-1:0]  wr_addr_q;
  word_cnt_t          wr_count_q;
  logic [BUF_AW-1:0]  rd_addr_q;
  word_cnt_t          rd_left_q;
  beat_cnt_t          out_left_q;
  logic               cw_fire;
  logic               out_fire;
  logic               read;
  logic               load;
  logic               hold_free;
  logic               rdata_valid_q;
  logic               hold_valid_q;
  logic               hold_high_q;
  logic [AXI_DW-1:0]  hold_q;
  logic [AXI_DW-1:0]  ram_rdata;

  assign cw_ready  = cw_state_q == CW_FILL;
  assign cw_fire   = cw_valid && cw_ready;
  assign out_valid = hold_valid_q;
  assign out_data  = hold_high_q ? hold_q[AXI_DW-1:AXIS_DW] : hold_q[AXIS_DW-1:0];
  assign out_last  = out_left_q == beat_cnt_t'(1'b1);
  assign out_fire  = out_valid && out_ready;
  assign hold_free = !hold_valid_q || (out_fire && (hold_high_q || out_last));
  assign load      = rdata_valid_q && hold_free;
  assign read      = cw_state_q == CW_DRAIN && rd_left_q != '0 && (!rdata_valid_q || load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_state_q    <= CW_FILL;
      wr_addr_q     <= '0;
      wr_count_q    <= '0;
      rd_left_q     <= '0;
      out_left_q    <= '0;
      rdata_valid_q <= 1'b0;
      hold_valid_q  <= 1'b0;
      hold_high_q   <= 1'b0;
    end else begin
      case (cw_state_q)
        CW_FILL: begin
          if (cw_fire) begin
            wr_addr_q  <= wr_addr_q + BUF_AW'(1'b1);
            wr_count_q <= wr_count_q + word_cnt_t'(1'b1);
            if (cw_last) begin
              cw_state_q <= CW_FULL;
            end
          end
        end
        CW_FULL: begin
          if (res_fire) begin
            cw_state_q <= with_data ? CW_DRAIN : CW_FILL;
            wr_addr_q  <= '0;
            wr_count_q <= '0;
            rd_left_q  <= wr_count_q;
            out_left_q <= out_beats_q;
          end
        end
        CW_DRAIN: begin
          if (read) begin
            rd_left_q <= rd_left_q - word_cnt_t'(1'b1);
          end
          if (out_fire) begin
            out_left_q <= out_left_q - beat_cnt_t'(1'b1);
            if (out_last) begin
              cw_state_q <= CW_FILL;
            end
          end
        end
        default: begin
          cw_state_q <= CW_FILL;
        end
      endcase

      rdata_valid_q <= read || (rdata_valid_q && !load);
      if (load) begin
        hold_valid_q <= 1'b1;
        hold_high_q  <= 1'b0;
      end else if (out_fire) begin
        if (hold_high_q || out_last) begin
          hold_valid_q <= 1'b0;
        end
        hold_high_q <= !hold_high_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cw_state_q == CW_FULL && res_fire) begin
      rd_addr_q <= '0;
    end else if (read) begin
      rd_addr_q <= rd_addr_q + BUF_AW'(1'b1);
    end
    if (load) begin
      hold_q <= ram_rdata;
    end
  end

  spb_ram #(
    .DEPTH(BUF_DEPTH),
    .WIDTH(AXI_DW)
  ) u_cw_ram (
    .clk  (clk),
    .req  (cw_fire || read),
    .we   (cw_fire),
    .addr (cw_fire ? wr_addr_q : rd_addr_q),
    .wdata(cw_data),
    .rdata(ram_rdata)
  );

endmodule
