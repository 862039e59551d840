#!/usr/bin/env python3
# =============================================================================
# spb_fb_sched_rom.py : writes the row step schedule table
# =============================================================================

import argparse
import sys
from pathlib import Path

OUTPUT = Path(__file__).resolve().with_suffix(".sv")

# Widths of spb_pkg and spb_cn_pkg the table is written for
DEG_W = 4
FB_STEP_W = 5
FB_INDEX_W = 4
FB_ENGINE_W = 3
FB_ENGINES = 6

# Steps of a row in issue order, by degree. A step is written as the kind and
# index of the message it produces, then the engine after the colon.
SCHEDULE = {
    3: "F1:0 B1:1 V1:2",
    4: "F1:0 B2:1 F2:2 B1:3 V1:4 V2:5",
    5: "F1:0 B3:1 F2:0 B2:1 V2:4 F3:0 B1:1 V1:2 V3:3",
    6: "F1:0 B4:1 F2:0 B3:1 F3:0 B2:1 V2:2 V3:3 F4:0 B1:1 V1:4 V4:5",
    7: "F1:0 B5:1 F2:0 B4:1 F3:0 B3:1 V3:2 F4:0 B2:1 V2:4 V4:5 F5:0 B1:1"
       " V1:2 V5:3",
    8: "F1:0 B6:1 F2:0 B5:1 F3:0 B4:1 F4:0 B3:1 V3:4 V4:5 F5:0 B2:1 V2:2"
       " V5:3 F6:0 B1:1 V1:4 V6:5",
    9: "F1:0 B7:1 F2:0 B6:1 F3:0 B5:1 F4:0 B4:1 V4:4 F5:0 B3:1 V3:2 V5:3"
       " F6:0 B2:1 V2:4 V6:5 F7:0 B1:1 V1:2 V7:3",
    10: "F1:0 B8:1 F2:0 B7:1 F3:0 B6:1 F4:0 B5:1 F5:0 B4:1 V4:2 V5:3 F6:0"
        " B3:1 V3:4 V6:5 F7:0 B2:1 V2:2 V7:3 F8:0 B1:1 V1:4 V8:5",
    11: "F1:0 B9:1 F2:0 B8:1 F3:0 B7:1 F4:0 B6:1 F5:0 B5:1 V5:2 F6:0 B4:1"
        " V4:4 V6:5 F7:0 B3:1 V3:2 V7:3 F8:0 B2:1 V2:4 V8:5 F9:0 B1:1 V1:2"
        " V9:3",
    12: "F1:0 B10:1 F2:0 B9:1 F3:0 B8:1 F4:0 B7:1 F5:0 B6:1 F6:0 B5:1 V5:4"
        " V6:5 F7:0 B4:1 V4:2 V7:3 F8:0 B3:1 V3:4 V8:5 F9:0 B2:1 V2:2 V9:3"
        " F10:0 B1:1 V1:4 V10:5",
}

HEADER = """\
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

  if (DEG_W != {deg_w} || FB_STEP_W != {step_w} || FB_INDEX_W != {index_w}
      || FB_ENGINE_W != {engine_w} || FB_ENGINES != {engines}) begin : g_width_check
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
"""

FOOTER = """\
      default: ;
    endcase
  end

endmodule
"""


def parse(text):
    steps = []
    for word in text.split():
        message, engine = word.split(":")
        steps.append((message[0], int(message[1:]), int(engine)))
    return steps


def check(degree, steps):
    if not 0 < degree < 1 << DEG_W:
        sys.exit(f"degree {degree} does not fit DEG_W")
    if len(steps) >= 1 << FB_STEP_W:
        sys.exit(f"degree {degree}: {len(steps)} steps do not fit FB_STEP_W")
    for kind, index, engine in steps:
        if kind not in "FBV" or not 0 < index < 1 << FB_INDEX_W or not 0 <= engine < FB_ENGINES:
            sys.exit(f"degree {degree}: bad step {kind}{index}:{engine}")


def render():
    lines = [HEADER.format(deg_w=DEG_W, step_w=FB_STEP_W, index_w=FB_INDEX_W,
                           engine_w=FB_ENGINE_W, engines=FB_ENGINES)]
    for degree in sorted(SCHEDULE):
        steps = parse(SCHEDULE[degree])
        check(degree, steps)
        left = [0] * len(steps)
        mask = 0
        for i in reversed(range(len(steps))):
            mask |= 1 << steps[i][2]
            left[i] = mask
        lines.append(f"      {degree}: begin\n")
        lines.append("        case (index)\n")
        for i, (kind, index, engine) in enumerate(steps):
            label = f"{i}:"
            lines.append(f"          {label:<4}step = make(FB_{kind}, {index:>2}, {engine},"
                         f" {FB_ENGINES}'b{left[i]:0{FB_ENGINES}b});\n")
        lines.append("          default: ;\n")
        lines.append("        endcase\n")
        lines.append("      end\n")
    lines.append(FOOTER)
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Write spb_fb_sched_rom.sv.")
    parser.add_argument("--check", action="store_true",
                        help="fail if the file differs from the table instead of writing it")
    args = parser.parse_args()
    text = render()
    if args.check:
        if not OUTPUT.is_file() or OUTPUT.read_text() != text:
            sys.exit(f"{OUTPUT.name} is out of date, rerun {Path(__file__).name}")
        return
    OUTPUT.write_text(text)


if __name__ == "__main__":
    main()
