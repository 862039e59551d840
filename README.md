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

## Features

The features below run in the tests of `make test`, end to end through both tops where
the build has them, with results compared bit for bit with the C++ reference model:

* Profiles over GF(64) and GF(256) with N.m up to 4,096 bits, up to 2,728 edges, layers
  of one to eight rows, loaded through APB, validated by a separate command and
  committed atomically with reference counts per copy.
* Decoding with n_m of 8 to 32, step budget up to 2.n_m, two frames in flight, convergence
  and failure statuses and iteration counts equal to the model.
* Depuncturing by redundancy version and saturating HARQ combining (on-chip in Inline,
  in system memory in Offload).
* Offload: four rings with priorities, descriptor fetch, completion records per ring,
  encode jobs through the encoder.
* Inline: bursts with a TUSER header and one output packet per job.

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
in dv/tests/known_failures.txt are reported as KNOWN and do not fail the run. CI runs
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

Every figure below was measured by the make target named with it. Cycle counts are at
the clock of the design and come from the tests of `make test` unless another target is
named.

| Figure | Value | Measured by |
| --- | --- | --- |
| Throughput, test code, 10 iterations, back to back (target 3,600) | 2,907 cycles per codeword | make test (dec_core_throughput) |
| Layer latency, test code, B = 2.n_m (goal under 128) | 153 cycles on average, 183 at most, issue to last result | make test (dec_core_layer_latency, failing) |
| Edge-table stall, irregular weight-4 profile, both frames on one copy (design review R9) | 6,229 stalled request cycles of 34,512 requests; 64,803 cycles against 63,949 on two copies (+1.3%) | make test (dec_core_r9_one_copy, dec_core_r9_two_copies) |
| Layers taken by the check node array, two test-code frames | about one every 18 cycles (n_m = 16) | make test (dec_core_throughput) |
| Check engine step interval, B = n_m and 2.n_m | n_m / 2 and n_m cycles (n_m = 8, 16, 32) | make test (ecn_interval, ecn_interval_gf64) |
| FB unit row interval, degree 4, B = 2.n_m | n_m cycles | make test (fb_unit_interval) |
| FB unit latency of a lone degree-4 row, n_m = 16, B = 32 | 89 cycles | make test (fb_unit_row_table) |
| VN engine step interval | n_m cycles (n_m = 8 to 32) | make test (vn_engine tests) |
| Former staging, test code (GF(64), N = 256, n_m = 16) | 565 cycles, 544 back to back | make test (sym_former_staging) |
| Former staging, GF(256), N = 512, n_m = 32 | 2,133 cycles, 2,112 back to back | make test (sym_former_staging) |
| Rate recovery throughput | 0.999 beats per cycle | make test (rate_rec_throughput) |
| Encoder, test code, back to back | 703 cycles per job | make test (encoder_cycles) |
| Profile validation, test code / 2,728 edges | 1,942 / 9,553 cycles | make test (profile manager tests) |
| Fixed-point model against float BP at FER 0.01 (target 0.4 dB) | 0.347 dB (BP 1.535 dB, model 1.882 dB Eb/N0), LLR scale 8, offset 6 | make accuracy |
| Formal proofs: reference counts, per-ring completion order, sorter output | all proved by k-induction (depths 2 to 4) | make formal |
| Mutants (deliberate test bugs on copies) | 26 rows: 21 killed, 5 proved equivalent, none waived | make mutants |

Synthesis results before placement, ASAP7 slow corner, 480 MHz (period 2,083 ps), with
30% of the period on every port:

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Layout | Measured by |
| --- | --- | --- | --- | --- | --- |
| spb_ecn | 49,111 | 6,757 | +993 | not run | make synth UNIT=spb_ecn |
| spb_former_lane | 8,339 | 1,210 | +1,027 | routed: +636 setup, +21 hold, 0 DRC | make synth / make pnr UNIT=spb_former_lane |
| spb_vn_engine | 17,809 | 2,421 | +1,111 | not run | make synth UNIT=spb_vn_engine |
| spb_profile_mgr | 132,230 | 15,001 + 90,429 in macros | -11 (port to port) | not run | make synth UNIT=spb_profile_mgr |
| spb_regs | 1,006 | 146 | +560 | routed: +421 setup, +11 hold, 0 DRC | make synth / make pnr UNIT=spb_regs |

## Implementation

Implementation uses the OpenROAD flow with ASAP7 from one configuration (syn/config.mk)
and one constraint file (syn/constraint.sdc). The clock is 480 MHz. Every port except the
clock has a maximum delay of 30% of the period and a minimum delay of 5% on inputs and
zero on outputs. There are no other timing exceptions. `make synth UNIT=<module>`
synthesizes one unit and `make pnr UNIT=<module>` takes it to routing, checking setup and
hold at the slow and fast corners, unrouted nets and router DRC. A design past 40,000
cells is laid out unit by unit. The flow runs in a folder outside the repository
(`SYN_WORK`, /tmp/spb_syn by default). For synthesis, `spb_ram` maps every array over
4,096 bits to ASAP7 fakeram macros when `SPB_SYNTH_MACROS` is defined.

## Known Issues

The items below are open. Tests that fail are listed in dv/tests/known_failures.txt
and do not fail `make test`.

| Item | Reason |
| --- | --- |
| Layer latency goal of 128 cycles missed (dec_core_layer_latency) | Each decoding slot issues one edge per cycle ahead of the 89-cycle engine path, so a test-code layer takes 153 cycles on average. Throughput is within its target. |
| reset_first_cycle_offload fails | The DMA holds axi_rready and axi_bready low while nothing is outstanding; the Interface Specification asks for high. |
| reset_first_cycle_inline not rerun | The harness was corrected to the reset-exit rules of the Interface Specification, Section 7, after its last (failing) run. |
| Code-change target (at most 64 idle cycles) not measured | No test counts idle cycles at the FB inputs yet. |
| Reconfiguration soak (10,000 frames, random commits) not written | Needs the short profiles of both fields and a top-level test. |
| Frame pairs above 32 pages cannot overlap | Design review R14; see the open points of the design review. |
| Top-level tests for aborts, AXI error injection, several rings and Inline length errors not written | The harness has the hooks; the tests exist only at unit level. |
| make coverage not available | The coverage flow and its 90% target are not set up. |
| Full-design synthesis not run | spb_fb_sched_rom is inferred as an 8,192-bit ROM, which the flow refuses above 4,096 bits; the design is about 2.5 million cells with 48 check engines of 49,000 cells each. |
| spb_profile_mgr misses timing by 11 ps alone | Port-to-port path of its register bus under 30% input and output budgets; inside the design the request comes from a flop, which was not checked. |
| Netlist simulation and start-from-X check not run | Needs fakeram7 simulation models that hold read data. |
| HARQ streams are serialized | The HARQ lock therefore never waits; the cost for back-to-back jobs on different processes is not measured. |
| Formal gaps | Eventual completion, the two-context check engine wrapper and reset under traffic are not proved. |
| Weight-4 edge-limit profile decodes far worse than BP at 3 dB | Seen on a few frames with make accuracy tooling; not diagnosed. |
| make test runs far past its ten-minute aim | Each top model took 16 to 22 minutes to build on a loaded 8-core machine; the flattened model is large and is now compiled file by file at -O1, which has not been timed on a quiet machine. |
| Verible formatting not applied | The team layout differs from Verible's default style. |

