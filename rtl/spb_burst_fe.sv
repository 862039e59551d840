// =============================================================================
// spb_burst_fe.sv : burst input, job acceptance and length checks
// =============================================================================

// The header beat is accepted in the cycle of the acceptance handshake, so its
// TREADY follows acc_ready. Body beats are written tentatively into the burst
// buffer and committed once TLAST and the length check agree. A job is handed
// on when its burst has ended.
module spb_burst_fe
  import spb_pkg::*;
#(
  parameter int BUF_DEPTH = 128
) (
  input logic clk,
  input logic rst_n,
  input logic enable,

  // Burst input
  input  logic [    AXIS_DW-1:0] axis_in_tdata,
  input  logic [AXIS_USER_W-1:0] axis_in_tuser,
  input  logic                   axis_in_tlast,
  input  logic                   axis_in_tvalid,
  output logic                   axis_in_tready,

  // Job acceptance
  output logic                           acc_valid,
  input  logic                           acc_ready,
  output logic              [SLOT_W-1:0] acc_slot,
  output spb_op_e                        acc_op,
  input  logic              [COPY_W-1:0] acc_copy,
  input  logic              [ GEN_W-1:0] acc_gen,
  input  spb_prof_hdr_t                  acc_hdr,
  input  spb_prof_derived_t              acc_derived,
  input  logic                           acc_ok,
  input  spb_cause_e                     acc_cause,

  // Job after its burst
  output logic                              job_valid,
  input  logic                              job_ready,
  output spb_job_t                          job,
  output spb_prof_hdr_t                     job_hdr,
  output spb_prof_derived_t                 job_derived,
  output logic              [LLR_CNT_W-1:0] job_llrs,
  output logic                              job_fail,
  output spb_cause_e                        job_cause,
  output logic                              job_has_data,

  // Committed burst data
  output logic               buf_valid,
  input  logic               buf_ready,
  output logic [AXIS_DW-1:0] buf_data,
  input  logic               buf_last,

  // Job held here
  input  logic             abort_held,  // before job_valid only
  output logic             busy,
  output logic [SEQ_W-1:0] next_seq,

  // Events
  output logic accepted,
  output logic burst_error
);

  localparam int BYTE_W = $clog2(LLRS_PER_BEAT);
  localparam int BEAT_W = LLR_CNT_W - BYTE_W;

  typedef logic [BEAT_W-1:0] beat_idx_t;
  typedef logic [LLR_CNT_W-1:0] count_t;

  localparam logic [FIELD_M_W-1:0] FIELD_GF256 = 4'd8;

  spb_burst_hdr_t header;

  assign header   = spb_burst_hdr_t'(axis_in_tuser);
  assign acc_slot = header.slot;
  assign acc_op   = OP_DECODE;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  logic       live_q;
  logic       busy_q;
  logic       active_q;
  logic       done_q;
  logic       buf_wr_ready;
  logic       hdr_fire;
  logic       body_fire;
  logic       copy_ok_q;
  logic       fail_q;
  logic       over_q;
  logic [SEQ_W-1:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic store_open;

  assign store_open     = copy_ok_q && !fail_q && !over_q;
  assign acc_valid      = axis_in_tvalid && !busy_q && enable && buf_wr_ready;
  assign hdr_fire       = acc_valid && acc_ready;
  assign axis_in_tready = live_q && (busy_q ? active_q && (buf_wr_ready || !store_open)
                                            : enable && buf_wr_ready && acc_ready);
  assign body_fire      = axis_in_tvalid && axis_in_tready && busy_q;
  assign accepted       = hdr_fire;
  assign busy           = busy_q;
  assign next_seq       = seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (hdr_fire) begin
      seq_q <= seq_q + SEQ_W'(1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      job.seq        <= seq_q;
      job.op         <= OP_DECODE;
      job.ring       <= '0;
      job.tag        <= header.tag;
      job.slot       <= header.slot;
      job.copy       <= acc_copy;
      job.gen        <= acc_gen;
      job.copy_ok    <= acc_ok;
      job.copy_cause <= acc_cause;
      job.rv         <= header.rv;
      job.harq       <= header.harq;
      job.new_data   <= header.new_data;
      job_hdr        <= acc_hdr;
      job_derived    <= acc_derived;
      job_llrs       <= header.llr_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Length check against the profile
  // ---------------------------------------------------------------------------
  // (N - P(RV)).m over three cycles: difference, product, compare.
  logic [1:0]       check_step_q;
  logic             checked_q;
  logic             check_gf256_q;
  logic [COL_W-1:0] check_n_q;
  logic [COL_W-1:0] check_punct_q;
  logic [COL_W-1:0] check_diff_q;
  count_t           check_expect_q;
  logic             count_bad;

  assign count_bad = check_step_q == 2'd3 && check_expect_q != job_llrs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_step_q <= '0;
      checked_q    <= 1'b0;
    end else if (hdr_fire) begin
      check_step_q <= acc_ok ? 2'd1 : 2'd0;
      checked_q    <= !acc_ok;
    end else if (check_step_q == 2'd3) begin
      check_step_q <= '0;
      checked_q    <= 1'b1;
    end else if (check_step_q != 2'd0) begin
      check_step_q <= check_step_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      check_gf256_q <= acc_hdr.m == FIELD_GF256;
      check_n_q     <= acc_hdr.n;
      check_punct_q <= acc_hdr.punct[header.rv];
    end
    if (check_step_q == 2'd1) begin
      check_diff_q <= check_n_q - check_punct_q;
    end
    if (check_step_q == 2'd2) begin
      check_expect_q <= check_gf256_q ? count_t'(check_diff_q) << 3
                                      : (count_t'(check_diff_q) << 2) + (count_t'(check_diff_q) << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  beat_idx_t  beat_q;
  beat_idx_t  last_beat_q;
  logic       none_q;
  logic       ended_q;
  logic       burst_err_q;
  spb_cause_e cause_q;
  logic       has_data_q;

  logic       beat_fire;
  beat_idx_t  beat_idx;
  beat_idx_t  last_beat;
  logic       none;
  logic       last_hit;
  logic       len_bad;
  logic       store;
  logic       fail_set;
  logic       fail_prev;
  spb_cause_e fail_cause;
  logic       finish;
  logic       buf_wr_close;
  logic       buf_wr_drop;

  assign beat_fire = hdr_fire || body_fire;
  assign beat_idx  = hdr_fire ? '0 : beat_q;
  assign none      = hdr_fire ? header.llr_count == '0 : none_q;
  assign last_beat = hdr_fire ? beat_idx_t'((header.llr_count - count_t'(1)) >> BYTE_W) : last_beat_q;
  assign last_hit  = !none && beat_idx == last_beat && (hdr_fire || !over_q);
  assign len_bad   = beat_fire && (hdr_fire || !over_q)
                  && (none || (axis_in_tlast && !last_hit) || (!axis_in_tlast && last_hit));
  assign store     = beat_fire && !none && (hdr_fire ? acc_ok : store_open) && !fail_set;
  assign fail_prev = fail_q && !hdr_fire;

  always_comb begin
    fail_set   = 1'b0;
    fail_cause = cause_q;
    if (hdr_fire && !acc_ok) begin
      fail_set   = 1'b1;
      fail_cause = acc_cause;
    end else if (!fail_prev && (len_bad || count_bad)) begin
      fail_set   = 1'b1;
      fail_cause = CAUSE_LENGTH;
    end else if (!fail_prev && busy_q && !done_q && abort_held) begin
      fail_set   = 1'b1;
      fail_cause = CAUSE_SW_ABORT;
    end
  end

  assign finish       = busy_q && !done_q && ended_q && checked_q;
  assign buf_wr_close = finish && !fail_q && !fail_set;
  assign buf_wr_drop  = fail_set && !hdr_fire && copy_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      active_q    <= 1'b0;
      done_q      <= 1'b0;
      fail_q      <= 1'b0;
      over_q      <= 1'b0;
      ended_q     <= 1'b0;
      burst_err_q <= 1'b0;
      has_data_q  <= 1'b0;
      copy_ok_q   <= 1'b0;
      beat_q      <= '0;
    end else begin
      if (hdr_fire) begin
        busy_q      <= 1'b1;
        active_q    <= !axis_in_tlast;
        ended_q     <= axis_in_tlast;
        done_q      <= 1'b0;
        fail_q      <= fail_set;
        over_q      <= last_hit || none;
        burst_err_q <= len_bad;
        has_data_q  <= 1'b0;
        copy_ok_q   <= acc_ok;
        beat_q      <= beat_idx_t'(1);
      end else begin
        if (body_fire) begin
          active_q <= !axis_in_tlast;
          ended_q  <= ended_q || axis_in_tlast;
          over_q   <= over_q || last_hit;
          if (!over_q) begin
            beat_q <= beat_q + beat_idx_t'(1);
          end
        end
        if (fail_set) begin
          fail_q <= 1'b1;
        end
        if (len_bad || count_bad) begin
          burst_err_q <= 1'b1;
        end
        if (finish) begin
          done_q     <= 1'b1;
          has_data_q <= buf_wr_close;
        end
        if (job_valid && job_ready) begin
          busy_q <= 1'b0;
          done_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      none_q      <= none;
      last_beat_q <= last_beat;
    end
    if (fail_set) begin
      cause_q <= fail_cause;
    end
  end

  assign job_valid    = done_q;
  assign job_fail     = fail_q;
  assign job_cause    = cause_q;
  assign job_has_data = has_data_q;
  assign burst_error  = job_valid && job_ready && burst_err_q;

  // ---------------------------------------------------------------------------
  // Burst buffer
  // ---------------------------------------------------------------------------
  spb_burst_buf #(
    .DEPTH(BUF_DEPTH)
  ) u_buf (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(store),
    .wr_ready(buf_wr_ready),
    .wr_data (axis_in_tdata),
    .wr_close(buf_wr_close),
    .wr_drop (buf_wr_drop),
    .rd_valid(buf_valid),
    .rd_ready(buf_ready),
    .rd_data (buf_data),
    .rd_last (buf_last)
  );

endmodule
