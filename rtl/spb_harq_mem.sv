// =============================================================================
// spb_harq_mem.sv : Inline HARQ buffers in on-chip RAM
// =============================================================================

// Process p occupies 128 words of 256 bits in RAM p / 2. A stream job locks
// its process, checks the identity and then serves the old buffer and takes
// the write-back, eight LLRs per beat. Writes go first on the RAM port; reads
// prefetch up to two words. After an abort no further word is written, and
// the process is invalidated at the release if a word had been written.
module spb_harq_mem
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Stream job
  input  logic                 sj_valid,
  output logic                 sj_ready,
  input  logic [   HARQ_W-1:0] sj_proc,
  input  logic [   SLOT_W-1:0] sj_slot,
  input  logic [    GEN_W-1:0] sj_gen,
  input  logic                 sj_new_data,
  input  logic [LLR_CNT_W-1:0] sj_llrs,      // N.m
  output logic                 sj_erase,
  input  logic                 sj_abort,
  input  logic                 sj_end,
  output logic                 sj_busy,

  // Old buffer
  output logic                                old_valid,
  input  logic                                old_ready,
  output logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] old_data,

  // Write-back
  input  logic                                wb_valid,
  output logic                                wb_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] wb_data,
  input  logic                                wb_last,

  // Slot commits
  input logic              commit_valid,
  input logic [SLOT_W-1:0] commit_slot,
  input logic [ GEN_W-1:0] commit_gen
);

  localparam int WORD_W = 256;
  localparam int BEATS = WORD_W / AXIS_DW;
  localparam int SUB_W = $clog2(BEATS);
  localparam int RAMS = NUM_HARQ / 2;
  localparam int RAM_DEPTH = 256;
  localparam int RAM_AW = $clog2(RAM_DEPTH);
  localparam int PROC_WORDS = RAM_DEPTH / 2;
  localparam int WORD_IDX_W = $clog2(PROC_WORDS) + 1;
  localparam int RAM_SEL_W = $clog2(RAMS);
  localparam int BYTE_W = $clog2(LLRS_PER_BEAT);
  localparam int BEAT_CNT_W = LLR_CNT_W - BYTE_W;

  typedef logic [BEATS-1:0][LLRS_PER_BEAT-1:0][LLR_W-1:0] word_t;
  typedef logic [WORD_W-1:0] flat_t;
  typedef logic [SUB_W-1:0] sub_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;
  typedef logic [LLR_CNT_W-1:0] llr_cnt_t;

  localparam sub_t SUB_LAST = sub_t'(BEATS - 1);

  // ---------------------------------------------------------------------------
  // Locks and identity
  // ---------------------------------------------------------------------------
  logic                busy_q;
  logic                sj_fire;
  logic                wb_begin;
  logic                rel_valid;
  logic                aborted_q;
  logic                abort_now;
  logic [HARQ_W-1:0]   proc_q;

  spb_harq_ctl u_ctl (
    .clk          (clk),
    .rst_n        (rst_n),
    .lock_req     (sj_valid && !busy_q),
    .lock_proc    (sj_proc),
    .lock_slot    (sj_slot),
    .lock_gen     (sj_gen),
    .lock_new_data(sj_new_data),
    .lock_grant   (sj_fire),
    .lock_erase   (sj_erase),
    .wb_begin     (wb_begin),
    .wb_proc      (proc_q),
    .rel_valid    (rel_valid),
    .rel_proc     (proc_q),
    .rel_ok       (!abort_now),
    .commit_valid (commit_valid),
    .commit_slot  (commit_slot),
    .commit_gen   (commit_gen)
  );

  assign sj_ready = !busy_q;
  assign sj_busy  = busy_q;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  logic      use_old_q;
  beat_cnt_t beats_q;
  word_idx_t words_q;
  logic      end_q;
  logic      wr_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      aborted_q <= 1'b0;
      end_q     <= 1'b0;
    end else if (sj_fire) begin
      busy_q    <= 1'b1;
      aborted_q <= 1'b0;
      end_q     <= 1'b0;
    end else if (rel_valid) begin
      busy_q <= 1'b0;
    end else begin
      aborted_q <= aborted_q || (busy_q && sj_abort);
      end_q     <= end_q || (busy_q && sj_end);
    end
  end

  always_ff @(posedge clk) begin
    if (sj_fire) begin
      proc_q    <= sj_proc;
      use_old_q <= !sj_new_data && !sj_erase;
      beats_q   <= beat_cnt_t'((sj_llrs + llr_cnt_t'(LLRS_PER_BEAT - 1)) >> BYTE_W);
      words_q   <= word_idx_t'((sj_llrs + llr_cnt_t'(WORD_W / LLR_W - 1)) >> (BYTE_W + SUB_W));
    end
  end

  assign rel_valid = busy_q && end_q && wr_done_q;

  // ---------------------------------------------------------------------------
  // Write-back gather
  // ---------------------------------------------------------------------------
  word_t     gather_q;
  sub_t      gather_count_q;
  logic      pend_valid_q;
  logic      pend_final_q;
  word_t     pend_data_q;
  word_idx_t wr_word_q;
  logic      begun_q;
  logic      wb_fire;
  logic      flush;
  logic      wr_now;
  word_t     gather_next;

  assign wb_ready  = busy_q && !wr_done_q;
  assign wb_fire   = wb_valid && wb_ready;
  assign abort_now = aborted_q || sj_abort;
  assign flush     = wb_fire && (wb_last || gather_count_q == SUB_LAST);
  assign wr_now    = pend_valid_q && !abort_now;
  assign wb_begin  = wr_now && !begun_q;

  always_comb begin
    gather_next = gather_q;
    gather_next[gather_count_q] = wb_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_count_q <= '0;
      pend_valid_q   <= 1'b0;
      pend_final_q   <= 1'b0;
      wr_done_q      <= 1'b0;
      begun_q        <= 1'b0;
      wr_word_q      <= '0;
    end else if (sj_fire) begin
      gather_count_q <= '0;
      pend_valid_q   <= 1'b0;
      wr_done_q      <= 1'b0;
      begun_q        <= 1'b0;
      wr_word_q      <= '0;
    end else begin
      pend_valid_q <= flush;
      if (flush) begin
        pend_final_q   <= wb_last;
        gather_count_q <= '0;
      end else if (wb_fire) begin
        gather_count_q <= gather_count_q + sub_t'(1);
      end
      if (pend_valid_q) begin
        wr_word_q <= wr_word_q + word_idx_t'(1);
        if (pend_final_q) begin
          wr_done_q <= 1'b1;
        end
      end
      if (wb_begin) begin
        begun_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_fire) begin
      gather_q <= gather_next;
    end
    if (flush) begin
      pend_data_q <= gather_next;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  logic                      rd_issue;
  logic                      rd_inflight_q;
  word_idx_t                 rd_word_q;
  logic [1:0]                obuf_count_q;
  logic                      obuf_head_q;
  word_t [1:0]               obuf_q;
  logic                      ram_req;
  logic [RAM_AW-1:0]         ram_addr;
  logic [RAM_SEL_W-1:0]      ram_sel;
  flat_t [RAMS-1:0]          ram_rdata;

  assign rd_issue = busy_q && use_old_q && rd_word_q != words_q && !pend_valid_q
                 && (obuf_count_q + {1'b0, rd_inflight_q}) < 2'd2;
  assign ram_req  = wr_now || rd_issue;
  assign ram_sel  = proc_q[HARQ_W-1:1];
  assign ram_addr = {proc_q[0], pend_valid_q ? wr_word_q[RAM_AW-2:0] : rd_word_q[RAM_AW-2:0]};

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    spb_ram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
    ) u_ram (
      .clk  (clk),
      .req  (ram_req && ram_sel == RAM_SEL_W'(unsigned'(r))),
      .we   (wr_now),
      .addr (ram_addr),
      .wdata(flat_t'(pend_data_q)),
      .rdata(ram_rdata[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Old buffer beats
  // ---------------------------------------------------------------------------
  beat_cnt_t old_count_q;
  sub_t      old_sub_q;
  logic      old_fire;
  logic      obuf_pop;

  assign old_valid = obuf_count_q != 2'd0;
  assign old_data  = obuf_q[obuf_head_q][old_sub_q];
  assign old_fire  = old_valid && old_ready;
  assign obuf_pop  = old_fire && (old_sub_q == SUB_LAST || old_count_q == beats_q - beat_cnt_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inflight_q <= 1'b0;
      rd_word_q     <= '0;
      obuf_count_q  <= '0;
      obuf_head_q   <= 1'b0;
      old_sub_q     <= '0;
      old_count_q   <= '0;
    end else if (sj_fire) begin
      rd_word_q   <= '0;
      old_sub_q   <= '0;
      old_count_q <= '0;
    end else begin
      rd_inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_word_q <= rd_word_q + word_idx_t'(1);
      end
      obuf_count_q <= obuf_count_q + {1'b0, rd_inflight_q} - {1'b0, obuf_pop};
      if (obuf_pop) begin
        obuf_head_q <= !obuf_head_q;
        old_sub_q   <= '0;
      end else if (old_fire) begin
        old_sub_q <= old_sub_q + sub_t'(1);
      end
      if (old_fire) begin
        old_count_q <= old_count_q + beat_cnt_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_inflight_q) begin
      obuf_q[obuf_head_q^obuf_count_q[0]] <= word_t'(ram_rdata[ram_sel]);
    end
  end

endmodule
