// =============================================================================
// spb_former_gearbox.sv : LLR beats to one symbol per cycle
// =============================================================================

// A GF(64) symbol takes six LLRs, so four symbols span three beats and up to
// six LLRs wait in a remainder register. Symbols past an early last beat read
// zero LLRs, and beats past the last symbol are dropped up to the last beat.
module spb_former_gearbox
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame start
  input  logic               frame_valid,
  output logic               frame_ready,
  input  logic [FRAME_W-1:0] frame_id,
  input  logic               frame_gf256,
  input  logic [   NM_W-1:0] frame_nm,
  input  logic [ COST_W-1:0] frame_offset,
  input  logic [  COL_W-1:0] frame_n,

  // LLR beats
  input  logic                                llr_valid,
  output logic                                llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                llr_last,
  input  logic                                llr_abort,

  // Symbols, one per advance
  input  logic                                            advance,
  output logic                                            sym_valid,
  output spb_former_meta_t                                sym_meta,
  output logic             [LLRS_PER_BEAT-1:0][LLR_W-1:0] sym_llr,

  // Frame input state
  output logic input_busy,
  output logic input_abort
);

  localparam int REM_MAX = 6;

  typedef logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] beat_t;
  typedef logic [REM_MAX-1:0][LLR_W-1:0] rem_t;

  logic                          draining_q;
  logic                          ended_q;
  logic [1:0]                    rem_count_q;    // remainder LLRs / 2
  rem_t                          rem_q;
  spb_former_meta_t              meta_q;
  logic [COL_W-1:0]              last_col_q;

  logic                          running;
  logic                          rem_full;
  logic                          need_beat;
  logic                          take_beat;
  logic                          emit;
  logic                          sym_last;
  logic                          ended_now;
  logic                          drain_fire;
  beat_t                         beat;
  beat_t                         sym_next;
  rem_t                          rem_next;

  assign frame_ready = !input_busy;
  assign running     = input_busy && !draining_q;
  assign rem_full    = rem_count_q == 2'd3;
  assign need_beat   = meta_q.gf256 || !rem_full;
  assign emit        = running && advance && (!need_beat || ended_q || llr_valid);
  assign take_beat   = emit && need_beat && !ended_q;
  assign drain_fire  = draining_q && llr_valid;
  assign llr_ready   = (running && advance && need_beat && !ended_q) || draining_q;
  assign sym_last    = meta_q.col == last_col_q;
  assign ended_now   = ended_q || (take_beat && llr_last);
  assign beat        = ended_q ? beat_t'('0) : llr_data;

  // ---------------------------------------------------------------------------
  // Symbol assembly
  // ---------------------------------------------------------------------------
  always_comb begin
    sym_next = '0;
    rem_next = rem_q;
    if (meta_q.gf256) begin
      sym_next = beat;
    end else begin
      case (rem_count_q)
        2'd0: begin
          sym_next[5:0] = beat[5:0];
          rem_next[1:0] = beat[7:6];
        end
        2'd1: begin
          sym_next[5:0] = rem_t'({beat[3:0], rem_q[1:0]});
          rem_next[3:0] = beat[7:4];
        end
        2'd2: begin
          sym_next[5:0] = rem_t'({beat[1:0], rem_q[3:0]});
          rem_next      = beat[7:2];
        end
        default: begin
          sym_next[5:0] = rem_q;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_busy    <= 1'b0;
      input_abort   <= 1'b0;
      draining_q    <= 1'b0;
      ended_q       <= 1'b0;
      rem_count_q   <= '0;
      meta_q        <= '0;
      last_col_q    <= '0;
    end else if (frame_valid && frame_ready) begin
      input_busy    <= 1'b1;
      input_abort   <= 1'b0;
      draining_q    <= frame_n == '0;
      ended_q       <= 1'b0;
      rem_count_q   <= '0;
      meta_q.frame  <= frame_id;
      meta_q.col    <= '0;
      meta_q.gf256  <= frame_gf256;
      meta_q.nm     <= frame_nm;
      meta_q.offset <= frame_offset;
      last_col_q    <= frame_n - COL_W'(1'b1);
    end else begin
      if (take_beat && llr_last) begin
        ended_q     <= 1'b1;
        input_abort <= llr_abort;
      end
      if (emit) begin
        meta_q.col  <= meta_q.col + COL_W'(1'b1);
        rem_count_q <= meta_q.gf256 ? 2'd0 : rem_count_q + 2'd1;
        if (sym_last) begin
          if (ended_now) begin
            input_busy <= 1'b0;
          end else begin
            draining_q <= 1'b1;
          end
        end
      end
      if (drain_fire && llr_last) begin
        input_busy  <= 1'b0;
        input_abort <= llr_abort;
        draining_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      rem_q <= rem_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
    end else if (advance) begin
      sym_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sym_meta <= meta_q;
      sym_llr  <= sym_next;
    end
  end

endmodule
