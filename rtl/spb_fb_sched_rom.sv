// =============================================================================
// spb_fb_sched_rom.sv : step schedule of a row by degree
// =============================================================================

// Round r of a row of degree dc holds F_r, B_(dc-1-r) and every V_k whose two
// operands come from earlier rounds, so a row takes dc - 2 rounds. F steps run
// on engine 0 and B steps on engine 1. V steps use engines 2 and 3 in odd
// rounds and 4 and 5 in even rounds. Degree 4 is the exception: its second
// round takes engines 2 to 5, so consecutive rows of degree 4 never share an
// engine between their rounds.
module spb_fb_sched_rom
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input  logic [DEG_W-1:0]     degree,
  input  logic [FB_STEP_W-1:0] index,
  output spb_fb_step_t         step
);

  localparam int DEGREES = 1 << DEG_W;
  localparam int INDICES = 1 << FB_STEP_W;

  function automatic spb_fb_step_t make(input spb_fb_kind_e           kind,
                                        input logic [FB_INDEX_W-1:0]  k,
                                        input logic [FB_ENGINE_W-1:0] engine);
    make              = '0;
    make.valid        = 1'b1;
    make.kind         = kind;
    make.index        = k;
    make.engine       = engine;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps in issue order
  // ---------------------------------------------------------------------------
  function automatic spb_fb_step_t listed(input int dc, input int i);
    listed = '0;
    case (dc)
      3: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  1, 1);
        2:  listed = make(FB_V,  1, 2);
        default: ;
      endcase
      4: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  2, 1);
        2:  listed = make(FB_F,  2, 2);
        3:  listed = make(FB_B,  1, 3);
        4:  listed = make(FB_V,  1, 4);
        5:  listed = make(FB_V,  2, 5);
        default: ;
      endcase
      5: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  3, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  2, 1);
        4:  listed = make(FB_V,  2, 4);
        5:  listed = make(FB_F,  3, 0);
        6:  listed = make(FB_B,  1, 1);
        7:  listed = make(FB_V,  1, 2);
        8:  listed = make(FB_V,  3, 3);
        default: ;
      endcase
      6: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  4, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  3, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  2, 1);
        6:  listed = make(FB_V,  2, 2);
        7:  listed = make(FB_V,  3, 3);
        8:  listed = make(FB_F,  4, 0);
        9:  listed = make(FB_B,  1, 1);
        10: listed = make(FB_V,  1, 4);
        11: listed = make(FB_V,  4, 5);
        default: ;
      endcase
      7: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  5, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  4, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  3, 1);
        6:  listed = make(FB_V,  3, 2);
        7:  listed = make(FB_F,  4, 0);
        8:  listed = make(FB_B,  2, 1);
        9:  listed = make(FB_V,  2, 4);
        10: listed = make(FB_V,  4, 5);
        11: listed = make(FB_F,  5, 0);
        12: listed = make(FB_B,  1, 1);
        13: listed = make(FB_V,  1, 2);
        14: listed = make(FB_V,  5, 3);
        default: ;
      endcase
      8: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  6, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  5, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  4, 1);
        6:  listed = make(FB_F,  4, 0);
        7:  listed = make(FB_B,  3, 1);
        8:  listed = make(FB_V,  3, 4);
        9:  listed = make(FB_V,  4, 5);
        10: listed = make(FB_F,  5, 0);
        11: listed = make(FB_B,  2, 1);
        12: listed = make(FB_V,  2, 2);
        13: listed = make(FB_V,  5, 3);
        14: listed = make(FB_F,  6, 0);
        15: listed = make(FB_B,  1, 1);
        16: listed = make(FB_V,  1, 4);
        17: listed = make(FB_V,  6, 5);
        default: ;
      endcase
      9: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  7, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  6, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  5, 1);
        6:  listed = make(FB_F,  4, 0);
        7:  listed = make(FB_B,  4, 1);
        8:  listed = make(FB_V,  4, 4);
        9:  listed = make(FB_F,  5, 0);
        10: listed = make(FB_B,  3, 1);
        11: listed = make(FB_V,  3, 2);
        12: listed = make(FB_V,  5, 3);
        13: listed = make(FB_F,  6, 0);
        14: listed = make(FB_B,  2, 1);
        15: listed = make(FB_V,  2, 4);
        16: listed = make(FB_V,  6, 5);
        17: listed = make(FB_F,  7, 0);
        18: listed = make(FB_B,  1, 1);
        19: listed = make(FB_V,  1, 2);
        20: listed = make(FB_V,  7, 3);
        default: ;
      endcase
      10: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  8, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  7, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  6, 1);
        6:  listed = make(FB_F,  4, 0);
        7:  listed = make(FB_B,  5, 1);
        8:  listed = make(FB_F,  5, 0);
        9:  listed = make(FB_B,  4, 1);
        10: listed = make(FB_V,  4, 2);
        11: listed = make(FB_V,  5, 3);
        12: listed = make(FB_F,  6, 0);
        13: listed = make(FB_B,  3, 1);
        14: listed = make(FB_V,  3, 4);
        15: listed = make(FB_V,  6, 5);
        16: listed = make(FB_F,  7, 0);
        17: listed = make(FB_B,  2, 1);
        18: listed = make(FB_V,  2, 2);
        19: listed = make(FB_V,  7, 3);
        20: listed = make(FB_F,  8, 0);
        21: listed = make(FB_B,  1, 1);
        22: listed = make(FB_V,  1, 4);
        23: listed = make(FB_V,  8, 5);
        default: ;
      endcase
      11: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B,  9, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  8, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  7, 1);
        6:  listed = make(FB_F,  4, 0);
        7:  listed = make(FB_B,  6, 1);
        8:  listed = make(FB_F,  5, 0);
        9:  listed = make(FB_B,  5, 1);
        10: listed = make(FB_V,  5, 2);
        11: listed = make(FB_F,  6, 0);
        12: listed = make(FB_B,  4, 1);
        13: listed = make(FB_V,  4, 4);
        14: listed = make(FB_V,  6, 5);
        15: listed = make(FB_F,  7, 0);
        16: listed = make(FB_B,  3, 1);
        17: listed = make(FB_V,  3, 2);
        18: listed = make(FB_V,  7, 3);
        19: listed = make(FB_F,  8, 0);
        20: listed = make(FB_B,  2, 1);
        21: listed = make(FB_V,  2, 4);
        22: listed = make(FB_V,  8, 5);
        23: listed = make(FB_F,  9, 0);
        24: listed = make(FB_B,  1, 1);
        25: listed = make(FB_V,  1, 2);
        26: listed = make(FB_V,  9, 3);
        default: ;
      endcase
      12: case (i)
        0:  listed = make(FB_F,  1, 0);
        1:  listed = make(FB_B, 10, 1);
        2:  listed = make(FB_F,  2, 0);
        3:  listed = make(FB_B,  9, 1);
        4:  listed = make(FB_F,  3, 0);
        5:  listed = make(FB_B,  8, 1);
        6:  listed = make(FB_F,  4, 0);
        7:  listed = make(FB_B,  7, 1);
        8:  listed = make(FB_F,  5, 0);
        9:  listed = make(FB_B,  6, 1);
        10: listed = make(FB_F,  6, 0);
        11: listed = make(FB_B,  5, 1);
        12: listed = make(FB_V,  5, 4);
        13: listed = make(FB_V,  6, 5);
        14: listed = make(FB_F,  7, 0);
        15: listed = make(FB_B,  4, 1);
        16: listed = make(FB_V,  4, 2);
        17: listed = make(FB_V,  7, 3);
        18: listed = make(FB_F,  8, 0);
        19: listed = make(FB_B,  3, 1);
        20: listed = make(FB_V,  3, 4);
        21: listed = make(FB_V,  8, 5);
        22: listed = make(FB_F,  9, 0);
        23: listed = make(FB_B,  2, 1);
        24: listed = make(FB_V,  2, 2);
        25: listed = make(FB_V,  9, 3);
        26: listed = make(FB_F, 10, 0);
        27: listed = make(FB_B,  1, 1);
        28: listed = make(FB_V,  1, 4);
        29: listed = make(FB_V, 10, 5);
        default: ;
      endcase
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Table with the engines still ahead of each step
  // ---------------------------------------------------------------------------
  function automatic spb_fb_step_t [DEGREES*INDICES-1:0] build();
    spb_fb_step_t [DEGREES*INDICES-1:0] table_rows;
    logic         [FB_ENGINES-1:0]      left;
    for (int dc = 0; dc < DEGREES; dc++) begin
      left = '0;
      for (int i = INDICES - 1; i >= 0; i--) begin
        table_rows[dc*INDICES + i] = listed(dc, i);
        if (table_rows[dc*INDICES + i].valid) begin
          left[table_rows[dc*INDICES + i].engine] = 1'b1;
        end
        table_rows[dc*INDICES + i].engines_left = left;
      end
    end
    return table_rows;
  endfunction

  localparam spb_fb_step_t [DEGREES*INDICES-1:0] TABLE = build();

  assign step = TABLE[{degree, index}];

endmodule
