// =============================================================================
// spb_enc_pack.sv : encoder parity symbol packing into beats
// =============================================================================

// Parity symbols follow the information bits at bit K.m of the transmitted
// stream. The first beat therefore starts as the last information beat, and
// each symbol is shifted by its bit offset within a byte, then placed on two
// byte lanes.
module spb_enc_pack
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic                 start,
  input  logic                 start_gf256,
  input  logic [BIT_CNT_W-1:0] start_bits,   // K.m
  input  logic [   BEAT_W-1:0] start_tail,
  output logic                 done,

  // Parity symbols
  input logic             sym_valid,
  input logic [SYM_W-1:0] sym_data,
  input logic             sym_last,

  // Beats to the codeword buffer
  output logic               beat_we,
  output logic [BEAT_AW-1:0] beat_addr,
  output logic [ BEAT_W-1:0] beat_wdata
);

  localparam int BYTE_W = 8;
  localparam int BYTE_AW = $clog2(BYTE_W);
  localparam int BEAT_BITS_W = $clog2(BEAT_W);
  localparam int LANE_W = BEAT_BITS_W - BYTE_AW;
  localparam int LANES = BEAT_W / BYTE_W + 1;
  localparam int EXT_W = LANES * BYTE_W;
  localparam int PLACE_W = 2 * BYTE_W;
  localparam int GF64_M = 6;

  typedef logic [LANES-1:0][BYTE_W-1:0] ext_t;

  // ---------------------------------------------------------------------------
  // Shift within a byte
  // ---------------------------------------------------------------------------
  logic                  gf256_q;
  logic [BIT_CNT_W-1:0]  offset_q;
  logic [BEAT_BITS_W:0]  offset_in_beat;
  logic [BEAT_BITS_W:0]  offset_step;

  logic                  shift_valid_q;
  logic                  shift_last_q;
  logic [PLACE_W-1:0]    shift_bits_q;
  logic [LANE_W-1:0]     shift_lane_q;
  logic                  shift_cross_q;
  logic [BEAT_AW-1:0]    shift_addr_q;

  assign offset_in_beat = {1'b0, offset_q[BEAT_BITS_W-1:0]};
  assign offset_step    = offset_in_beat + (gf256_q ? (BEAT_BITS_W+1)'(unsigned'(SYM_W)) : (BEAT_BITS_W+1)'(unsigned'(GF64_M)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      shift_last_q  <= 1'b0;
    end else begin
      shift_valid_q <= sym_valid;
      shift_last_q  <= sym_valid && sym_last;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gf256_q  <= start_gf256;
      offset_q <= start_bits;
    end else if (sym_valid) begin
      offset_q <= offset_q + (gf256_q ? BIT_CNT_W'(unsigned'(SYM_W)) : BIT_CNT_W'(unsigned'(GF64_M)));
    end
    if (sym_valid) begin
      shift_bits_q  <= PLACE_W'(sym_data) << offset_q[BYTE_AW-1:0];
      shift_lane_q  <= offset_q[BEAT_BITS_W-1:BYTE_AW];
      shift_cross_q <= offset_step[BEAT_BITS_W];
      shift_addr_q  <= offset_q[BEAT_BITS_W+BEAT_AW-1:BEAT_BITS_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Byte lanes
  // ---------------------------------------------------------------------------
  ext_t              ext_q;
  ext_t              placed;
  logic              flush_q;

  always_comb begin
    placed = ext_q;
    for (int lane = 0; lane < LANES - 1; lane++) begin
      if (shift_lane_q == LANE_W'(unsigned'(lane))) begin
        placed[lane]     = ext_q[lane] | shift_bits_q[BYTE_W-1:0];
        placed[lane + 1] = ext_q[lane + 1] | shift_bits_q[PLACE_W-1:BYTE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ext_q <= ext_t'({BYTE_W'(1'b0), start_tail});
    end else if (shift_valid_q) begin
      ext_q <= shift_cross_q ? ext_t'(EXT_W'(placed[LANES-1])) : placed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      beat_we <= 1'b0;
      done    <= 1'b0;
    end else begin
      flush_q <= shift_valid_q && shift_last_q;
      beat_we <= (shift_valid_q && shift_cross_q) || (flush_q && offset_q[BEAT_BITS_W-1:0] != '0);
      done    <= flush_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid_q && shift_cross_q) begin
      beat_addr  <= shift_addr_q;
      beat_wdata <= BEAT_W'(placed);
    end else if (flush_q) begin
      beat_addr  <= offset_q[BEAT_BITS_W+BEAT_AW-1:BEAT_BITS_W];
      beat_wdata <= BEAT_W'(ext_q);
    end
  end

endmodule
