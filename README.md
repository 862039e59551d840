# Sprayberry-NBLDPC

Sprayberry-NBLDPC is a non-binary LDPC codec over GF(64) and GF(256) for codewords of up
to 4,096 bits, with codes that software loads at run time. The decoder is a layered
low-memory extended min-sum decoder with truncated messages of 8 to 32 entries. The
block ships as two builds from one source tree:

* **Offload** (`spb_offload`): encoder and decoder, four descriptor ring pairs, AXI4
  manager (128-bit), HARQ buffers in system memory.
* **Inline** (`spb_inline`): decoder only, AXI4-Stream in and out, 16 HARQ processes in
  on-chip SRAM.

Both builds have an APB4 register port, one interrupt and one clock.

```
             APB4                       AXI4 (Offload)  or  AXI4-Stream in/out (Inline)
               |                                   |
        +------+------+                  +---------+-----------+
        | spb_regs    |----ring regs---->| spb_offload_io      |  rings, DMA, HARQ, completions
        | spb_profile |<---acceptance----| spb_inline_io       |  burst parser, HARQ SRAM, packets
        |  _mgr       |                  |   spb_rate_rec      |  depuncture, HARQ combine
        +------+------+                  +---------+-----------+
               | edge tables, release              | jobs, combined LLRs, results
               |                         +---------+---------------------------------+
               +------------------------>| spb_dec_core                              |
               |                         |  spb_sym_former -> spb_msg_mem (8 banks)  |
               |                         |  spb_layer_sched -> 8 lanes:              |
               |                         |   VN unit -> GF perm -> FB unit (6 ECN)   |
               |                         |   -> GF perm -> decision, syndrome        |
               |                         |  spb_output                               |
               |                         +-------------------------------------------+
               +------------------------> spb_encoder (Offload)
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, registers, profile format, descriptors, bursts, packets, statuses, reset, ordering of simultaneous requests |
| doc/algorithm.rst | Bit-exact decoding and encoding arithmetic |
| doc/microarchitecture.rst | Units, frames and pages, layer pipeline, memories |
| doc/design_review.rst | Design review findings, fixes and covering tests |
| sw/spb_regs.h | Register header for software |

## Repository

| Folder | Contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, `spb_offload.f` and `spb_inline.f` file lists, lint waivers |
| dv/model/ | Transaction-level C++ reference model |
| dv/harness/ | Verilator C++ harness of both tops |
| dv/tb/ | Unit testbenches |
| dv/checkers/ | Bound assertion checkers |
| dv/tests/cases/ | Generated test profiles and their generator |
| dv/scripts/ | Test runner, lint, mutants, accuracy and code scripts |
| syn/ | ASAP7 implementation scripts |

## Testing

The test command is

```
make test
```

It builds every unit testbench and both tops with Verilator and runs the test list
(dv/tests/testlist.txt) on fixed seeds with assertions on and random initial state. It
ends with one line `N passed, M failed`, where M counts unexpected failures. Tests listed
in dv/tests/known_failures.txt are reported as `KNOWN` and do not fail the run. CI runs
`.ci/run`, which installs galois and runs `make lint`, `make elab` and `make test`.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both builds, waivers in rtl/lint/verilator.vlt and dv/scripts/lint.sh with reasons |
| make elab | Yosys read_slang on both builds; fails on a latch, loop, undriven or multiply driven net, or an initial value |
| make test | Unit and top-level tests |
| make accuracy | Fixed-point model against floating-point BP, 5,000 frames per point |
| make mutants | Deliberate one-line RTL faults from dv/mutants/mutants.tsv, each run on a copy |
| make synth, make pnr | ASAP7 flow (see Implementation) |

## Measured Results

RESULTS

## Known Issues

KNOWN
