// =============================================================================
// spb_fb_sched_rom.sv : step schedule of a row by degree
// =============================================================================

// Written by spb_fb_sched_rom.py in this folder. Change the schedule there and
// rerun the script instead of editing this file.

// Round r of a row of degree dc holds F_r, B_(dc-1-r) and every V_k whose two
// operands come from earlier rounds, so a row takes dc - 2 rounds. F steps run
// on engine 0 and B steps on engine 1. V steps use engines 2 and 3 in odd
// rounds and 4 and 5 in even rounds. Degree 4 is the exception: its second
// round takes engines 2 to 5, so consecutive rows of degree 4 never share an
// engine between their rounds. Each step also carries the engines of itself
// and every later step of its row.
module spb_fb_sched_rom
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input  logic [DEG_W-1:0]     degree,
  input  logic [FB_STEP_W-1:0] index,
  output spb_fb_step_t         step
);

  if (DEG_W != 4 || FB_STEP_W != 5 || FB_INDEX_W != 4
      || FB_ENGINE_W != 3 || FB_ENGINES != 6) begin : g_width_check
    $error("spb_fb_sched_rom: package widths changed, rerun spb_fb_sched_rom.py");
  end

  function automatic spb_fb_step_t make(input spb_fb_kind_e           kind,
                                        input logic [FB_INDEX_W-1:0]  k,
                                        input logic [FB_ENGINE_W-1:0] engine,
                                        input logic [FB_ENGINES-1:0]  left);
    make              = '0;
    make.valid        = 1'b1;
    make.kind         = kind;
    make.index        = k;
    make.engine       = engine;
    make.engines_left = left;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps in issue order
  // ---------------------------------------------------------------------------
  // Both case levels stay nested, so synthesis never sees one table of every
  // degree as a single ROM.
  always_comb begin
    step = '0;
    case (degree)
      3: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b000111);
          1:  step = make(FB_B,  1, 1, 6'b000110);
          2:  step = make(FB_V,  1, 2, 6'b000100);
          default: ;
        endcase
      end
      4: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  2, 1, 6'b111110);
          2:  step = make(FB_F,  2, 2, 6'b111100);
          3:  step = make(FB_B,  1, 3, 6'b111000);
          4:  step = make(FB_V,  1, 4, 6'b110000);
          5:  step = make(FB_V,  2, 5, 6'b100000);
          default: ;
        endcase
      end
      5: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b011111);
          1:  step = make(FB_B,  3, 1, 6'b011111);
          2:  step = make(FB_F,  2, 0, 6'b011111);
          3:  step = make(FB_B,  2, 1, 6'b011111);
          4:  step = make(FB_V,  2, 4, 6'b011111);
          5:  step = make(FB_F,  3, 0, 6'b001111);
          6:  step = make(FB_B,  1, 1, 6'b001110);
          7:  step = make(FB_V,  1, 2, 6'b001100);
          8:  step = make(FB_V,  3, 3, 6'b001000);
          default: ;
        endcase
      end
      6: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  4, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  3, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  2, 1, 6'b111111);
          6:  step = make(FB_V,  2, 2, 6'b111111);
          7:  step = make(FB_V,  3, 3, 6'b111011);
          8:  step = make(FB_F,  4, 0, 6'b110011);
          9:  step = make(FB_B,  1, 1, 6'b110010);
          10: step = make(FB_V,  1, 4, 6'b110000);
          11: step = make(FB_V,  4, 5, 6'b100000);
          default: ;
        endcase
      end
      7: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  5, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  4, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  3, 1, 6'b111111);
          6:  step = make(FB_V,  3, 2, 6'b111111);
          7:  step = make(FB_F,  4, 0, 6'b111111);
          8:  step = make(FB_B,  2, 1, 6'b111111);
          9:  step = make(FB_V,  2, 4, 6'b111111);
          10: step = make(FB_V,  4, 5, 6'b101111);
          11: step = make(FB_F,  5, 0, 6'b001111);
          12: step = make(FB_B,  1, 1, 6'b001110);
          13: step = make(FB_V,  1, 2, 6'b001100);
          14: step = make(FB_V,  5, 3, 6'b001000);
          default: ;
        endcase
      end
      8: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  6, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  5, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  4, 1, 6'b111111);
          6:  step = make(FB_F,  4, 0, 6'b111111);
          7:  step = make(FB_B,  3, 1, 6'b111111);
          8:  step = make(FB_V,  3, 4, 6'b111111);
          9:  step = make(FB_V,  4, 5, 6'b111111);
          10: step = make(FB_F,  5, 0, 6'b111111);
          11: step = make(FB_B,  2, 1, 6'b111111);
          12: step = make(FB_V,  2, 2, 6'b111111);
          13: step = make(FB_V,  5, 3, 6'b111011);
          14: step = make(FB_F,  6, 0, 6'b110011);
          15: step = make(FB_B,  1, 1, 6'b110010);
          16: step = make(FB_V,  1, 4, 6'b110000);
          17: step = make(FB_V,  6, 5, 6'b100000);
          default: ;
        endcase
      end
      9: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  7, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  6, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  5, 1, 6'b111111);
          6:  step = make(FB_F,  4, 0, 6'b111111);
          7:  step = make(FB_B,  4, 1, 6'b111111);
          8:  step = make(FB_V,  4, 4, 6'b111111);
          9:  step = make(FB_F,  5, 0, 6'b111111);
          10: step = make(FB_B,  3, 1, 6'b111111);
          11: step = make(FB_V,  3, 2, 6'b111111);
          12: step = make(FB_V,  5, 3, 6'b111111);
          13: step = make(FB_F,  6, 0, 6'b111111);
          14: step = make(FB_B,  2, 1, 6'b111111);
          15: step = make(FB_V,  2, 4, 6'b111111);
          16: step = make(FB_V,  6, 5, 6'b101111);
          17: step = make(FB_F,  7, 0, 6'b001111);
          18: step = make(FB_B,  1, 1, 6'b001110);
          19: step = make(FB_V,  1, 2, 6'b001100);
          20: step = make(FB_V,  7, 3, 6'b001000);
          default: ;
        endcase
      end
      10: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  8, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  7, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  6, 1, 6'b111111);
          6:  step = make(FB_F,  4, 0, 6'b111111);
          7:  step = make(FB_B,  5, 1, 6'b111111);
          8:  step = make(FB_F,  5, 0, 6'b111111);
          9:  step = make(FB_B,  4, 1, 6'b111111);
          10: step = make(FB_V,  4, 2, 6'b111111);
          11: step = make(FB_V,  5, 3, 6'b111111);
          12: step = make(FB_F,  6, 0, 6'b111111);
          13: step = make(FB_B,  3, 1, 6'b111111);
          14: step = make(FB_V,  3, 4, 6'b111111);
          15: step = make(FB_V,  6, 5, 6'b111111);
          16: step = make(FB_F,  7, 0, 6'b111111);
          17: step = make(FB_B,  2, 1, 6'b111111);
          18: step = make(FB_V,  2, 2, 6'b111111);
          19: step = make(FB_V,  7, 3, 6'b111011);
          20: step = make(FB_F,  8, 0, 6'b110011);
          21: step = make(FB_B,  1, 1, 6'b110010);
          22: step = make(FB_V,  1, 4, 6'b110000);
          23: step = make(FB_V,  8, 5, 6'b100000);
          default: ;
        endcase
      end
      11: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B,  9, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  8, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  7, 1, 6'b111111);
          6:  step = make(FB_F,  4, 0, 6'b111111);
          7:  step = make(FB_B,  6, 1, 6'b111111);
          8:  step = make(FB_F,  5, 0, 6'b111111);
          9:  step = make(FB_B,  5, 1, 6'b111111);
          10: step = make(FB_V,  5, 2, 6'b111111);
          11: step = make(FB_F,  6, 0, 6'b111111);
          12: step = make(FB_B,  4, 1, 6'b111111);
          13: step = make(FB_V,  4, 4, 6'b111111);
          14: step = make(FB_V,  6, 5, 6'b111111);
          15: step = make(FB_F,  7, 0, 6'b111111);
          16: step = make(FB_B,  3, 1, 6'b111111);
          17: step = make(FB_V,  3, 2, 6'b111111);
          18: step = make(FB_V,  7, 3, 6'b111111);
          19: step = make(FB_F,  8, 0, 6'b111111);
          20: step = make(FB_B,  2, 1, 6'b111111);
          21: step = make(FB_V,  2, 4, 6'b111111);
          22: step = make(FB_V,  8, 5, 6'b101111);
          23: step = make(FB_F,  9, 0, 6'b001111);
          24: step = make(FB_B,  1, 1, 6'b001110);
          25: step = make(FB_V,  1, 2, 6'b001100);
          26: step = make(FB_V,  9, 3, 6'b001000);
          default: ;
        endcase
      end
      12: begin
        case (index)
          0:  step = make(FB_F,  1, 0, 6'b111111);
          1:  step = make(FB_B, 10, 1, 6'b111111);
          2:  step = make(FB_F,  2, 0, 6'b111111);
          3:  step = make(FB_B,  9, 1, 6'b111111);
          4:  step = make(FB_F,  3, 0, 6'b111111);
          5:  step = make(FB_B,  8, 1, 6'b111111);
          6:  step = make(FB_F,  4, 0, 6'b111111);
          7:  step = make(FB_B,  7, 1, 6'b111111);
          8:  step = make(FB_F,  5, 0, 6'b111111);
          9:  step = make(FB_B,  6, 1, 6'b111111);
          10: step = make(FB_F,  6, 0, 6'b111111);
          11: step = make(FB_B,  5, 1, 6'b111111);
          12: step = make(FB_V,  5, 4, 6'b111111);
          13: step = make(FB_V,  6, 5, 6'b111111);
          14: step = make(FB_F,  7, 0, 6'b111111);
          15: step = make(FB_B,  4, 1, 6'b111111);
          16: step = make(FB_V,  4, 2, 6'b111111);
          17: step = make(FB_V,  7, 3, 6'b111111);
          18: step = make(FB_F,  8, 0, 6'b111111);
          19: step = make(FB_B,  3, 1, 6'b111111);
          20: step = make(FB_V,  3, 4, 6'b111111);
          21: step = make(FB_V,  8, 5, 6'b111111);
          22: step = make(FB_F,  9, 0, 6'b111111);
          23: step = make(FB_B,  2, 1, 6'b111111);
          24: step = make(FB_V,  2, 2, 6'b111111);
          25: step = make(FB_V,  9, 3, 6'b111011);
          26: step = make(FB_F, 10, 0, 6'b110011);
          27: step = make(FB_B,  1, 1, 6'b110010);
          28: step = make(FB_V,  1, 4, 6'b110000);
          29: step = make(FB_V, 10, 5, 6'b100000);
          default: ;
        endcase
      end
      default: ;
    endcase
  end

endmodule
