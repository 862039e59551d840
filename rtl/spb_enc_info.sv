// =============================================================================
// spb_enc_info.sv : encoder information bit intake
// =============================================================================

// The beats go to the codeword buffer unchanged, because the information bits
// open the transmitted stream. A gearbox also cuts them into words of eight
// symbols for the scan pass. Beats of 128 bits and words of 48 or 64 bits are
// all whole 16-bit units, so the gearbox shifts in units only.
module spb_enc_info
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic                 start,
  input  logic                 start_gf256,
  input  logic [    COL_W-1:0] start_k,
  input  logic [BIT_CNT_W-1:0] start_bits,   // K.m
  output logic                 done,

  // Information bits
  input  logic              info_valid,
  output logic              info_ready,
  input  logic [BEAT_W-1:0] info_data,
  input  logic              info_last,

  // Symbol words to the scan pass
  output logic                   sym_we,
  output logic [SYM_WORD_AW-1:0] sym_addr,
  output logic [ SYM_WORD_W-1:0] sym_wdata,

  // Beats to the codeword buffer
  output logic               beat_we,
  output logic [BEAT_AW-1:0] beat_addr,
  output logic [ BEAT_W-1:0] beat_wdata,

  // Last beat, bits from K.m up cleared
  output logic [BEAT_W-1:0] tail
);

  localparam int UNIT_W = 16;
  localparam int HOLD_UNITS = 16;
  localparam int HOLD_W = HOLD_UNITS * UNIT_W;
  localparam int BEAT_UNITS = BEAT_W / UNIT_W;
  localparam int FILL_W = $clog2(HOLD_UNITS) + 1;
  localparam int GF64_M = 6;
  localparam int REM_W = $clog2(BEAT_W);

  localparam logic [FILL_W-1:0] CHUNK_GF64 = FILL_W'(unsigned'(SYMS_PER_WORD * GF64_M / UNIT_W));
  localparam logic [FILL_W-1:0] CHUNK_GF256 = FILL_W'(unsigned'(SYMS_PER_WORD * SYM_W / UNIT_W));
  localparam logic [FILL_W-1:0] ROOM = FILL_W'(unsigned'(HOLD_UNITS - BEAT_UNITS));
  localparam int SHIFT_GF64 = SYMS_PER_WORD * GF64_M;
  localparam int SHIFT_GF256 = SYMS_PER_WORD * SYM_W;

  typedef logic [SYM_WORD_AW:0] word_cnt_t;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  logic                  active_q;
  logic                  ended_q;
  logic                  gf256_q;
  word_cnt_t             words_left_q;
  logic [BEAT_CNT_W-1:0] beat_idx_q;
  logic [BEAT_CNT_W-1:0] beat_final_q;
  logic [REM_W-1:0]      rem_q;
  logic [SYM_WORD_AW-1:0] word_idx_q;

  logic                  accept;
  logic                  keep;
  logic                  emit;
  logic                  finish;

  assign finish = active_q && ended_q && words_left_q == '0;
  assign done   = finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ended_q  <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      ended_q  <= 1'b0;
    end else begin
      if (accept && info_last) begin
        ended_q <= 1'b1;
      end
      if (finish) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gf256_q      <= start_gf256;
      words_left_q <= word_cnt_t'((BIT_CNT_W'(start_k) + BIT_CNT_W'(unsigned'(SYMS_PER_WORD - 1))) >> $clog2(SYMS_PER_WORD));
      beat_idx_q   <= '0;
      beat_final_q <= BEAT_CNT_W'((start_bits - BIT_CNT_W'(1'b1)) >> REM_W);
      rem_q        <= start_bits[REM_W-1:0];
      word_idx_q   <= '0;
    end else begin
      if (emit) begin
        words_left_q <= words_left_q - word_cnt_t'(1'b1);
        word_idx_q   <= word_idx_q + SYM_WORD_AW'(1'b1);
      end
      if (accept && keep) begin
        beat_idx_q <= beat_idx_q + BEAT_CNT_W'(1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0] hold_q;
  logic [FILL_W-1:0] fill_q;
  logic [FILL_W-1:0] chunk;
  logic [FILL_W-1:0] fill_after;
  logic [HOLD_W-1:0] hold_after;
  logic [HOLD_W-1:0] beat_placed;
  logic              gather;

  // Beats past the word count are taken and dropped until the last one
  assign chunk      = gf256_q ? CHUNK_GF256 : CHUNK_GF64;
  assign emit       = active_q && words_left_q != '0 && (fill_q >= chunk || ended_q);
  assign gather     = words_left_q != '0;
  assign info_ready = active_q && !ended_q && (fill_q <= ROOM || !gather);
  assign accept     = info_valid && info_ready;
  assign keep       = beat_idx_q <= beat_final_q;

  always_comb begin
    fill_after = fill_q;
    hold_after = hold_q;
    if (emit) begin
      fill_after = (fill_q >= chunk) ? fill_q - chunk : '0;
      hold_after = gf256_q ? hold_q >> SHIFT_GF256 : hold_q >> SHIFT_GF64;
    end
  end

  always_comb begin
    beat_placed = '0;
    for (int unit_count = 0; unit_count <= int'(ROOM); unit_count++) begin
      if (fill_after == FILL_W'(unsigned'(unit_count))) begin
        beat_placed = HOLD_W'(info_data) << (unit_count * UNIT_W);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (start) begin
      fill_q <= '0;
    end else if (accept && gather) begin
      fill_q <= fill_after + FILL_W'(unsigned'(BEAT_UNITS));
    end else begin
      fill_q <= fill_after;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hold_q <= '0;
    end else if (accept && gather) begin
      hold_q <= hold_after | beat_placed;
    end else if (emit) begin
      hold_q <= hold_after;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol words
  // ---------------------------------------------------------------------------
  logic [SYM_WORD_W-1:0] word_unpacked;

  always_comb begin
    for (int sym = 0; sym < SYMS_PER_WORD; sym++) begin
      word_unpacked[sym*SYM_W+:SYM_W] = gf256_q ? hold_q[sym*SYM_W+:SYM_W] : {2'b00, hold_q[sym*GF64_M+:GF64_M]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_we <= 1'b0;
    end else begin
      sym_we <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sym_addr  <= word_idx_q;
      sym_wdata <= word_unpacked;
    end
  end

  // ---------------------------------------------------------------------------
  // Codeword buffer beats
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] tail_mask;

  always_comb begin
    for (int bit_idx = 0; bit_idx < BEAT_W; bit_idx++) begin
      tail_mask[bit_idx] = REM_W'(unsigned'(bit_idx)) < rem_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_we <= 1'b0;
    end else begin
      beat_we <= accept && keep;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && keep) begin
      beat_addr  <= beat_idx_q[BEAT_AW-1:0];
      beat_wdata <= info_data;
    end
    if (accept && beat_idx_q == beat_final_q) begin
      tail <= info_data & tail_mask;
    end
  end

endmodule
