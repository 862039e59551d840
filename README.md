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
  and failure statuses and iteration counts equal to the model, including a frame of the
  largest profile (2,728 edges).
* Depuncturing by redundancy version and saturating HARQ combining (on-chip in Inline,
  in system memory in Offload).
* Offload: four rings with priorities, descriptor fetch, completion records per ring,
  encode jobs through the encoder, AXI error responses on every transfer kind, and a full
  completion ring while the other rings continue.
* Inline: bursts with a TUSER header, one output packet per job, and bursts whose length
  disagrees with their header.
* Software aborts at every stage, reset in mid-traffic, and commits under traffic.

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
| rtl/ | SystemVerilog RTL, `spb_offload.f` and `spb_inline.f` file lists, lint waivers, the generator of the schedule ROM |
| dv/model/ | Transaction-level C++ reference model |
| dv/harness/ | Verilator C++ harness of both tops |
| dv/tb/ | Unit testbenches, shared helpers in dv/tb/common |
| dv/checkers/ | Bound assertion checkers with cover points |
| dv/coverage/ | Coverage exclusions with reasons and the list of cover points |
| dv/tests/cases/ | Generated test profiles and their generators |
| dv/scripts/ | Test runner, lint, coverage, mutants, accuracy and code scripts |
| dv/formal/ | SymbiYosys proofs and mutant equivalence miters |
| syn/ | ASAP7 implementation scripts |

## Testing

The test command is

```
make test
```

It builds every unit testbench and both tops with Verilator and runs the test list
(dv/tests/testlist.txt) on fixed seeds with assertions on and random initial state. It
ends with one line `N passed, M failed`, where M counts unexpected failures. Tests listed
in dv/tests/known_failures.txt are reported as KNOWN and do not fail the run.
SPB_BUILD_DIR sets the build folder (build/ by default).

The tops and the decoder-core testbench are built with Verilator's hierarchical
verilation: the units listed in dv/harness/hier.vlt (FB unit, VN unit, operand gather,
decision) and dv/tb/dec_core/hier.vlt are compiled once and shared by their eight
instances. A bound checker would land on such a unit's port-only stub, so the checkers of
these four units themselves run in their unit testbenches only; the checkers of the
modules inside them (check engine, sorter, VN engine) run in the top builds too.

CI runs `.ci/run`, which installs galois and runs `make lint`, `make elab`, `make test`,
`make formal`, the mutants enabled for CI and the equivalence proofs of the equivalent
mutants.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both builds, waivers in rtl/lint/verilator.vlt and dv/scripts/lint.sh with reasons; the schedule ROM against its generator |
| make elab | Yosys read_slang on both builds; fails on a latch, loop, undriven or multiply driven net, or an initial value |
| make test | Unit and top-level tests |
| make formal | SymbiYosys proofs of reference counts, validation, per-ring completion order and sorter output |
| make mutants | Deliberate one-line RTL faults from dv/mutants/mutants.tsv, each applied to a copy and run against its test |
| make coverage | Line and branch coverage of rtl/ over the test list, exclusions and cover points (outside CI) |
| make soak | Reconfiguration soak of 10,000 frames on both builds (outside CI) |
| make accuracy | Fixed-point model against floating-point BP, 5,000 frames per point |
| make synth, make pnr | ASAP7 flow (see Implementation) |

## Measured Results

Every figure below was measured by the make target named with it. Cycle counts are at
the clock of the design and come from the tests of `make test` unless another target is
named.

| Figure | Value | Measured by |
| --- | --- | --- |
| Throughput, test code, 10 iterations, back to back (target 3,600) | 2,995 cycles per codeword | make test (dec_core_throughput) |
| Layer latency, test code, B = 2.n_m (target under 128) | 128.8 cycles on average, 152 at most, issue to last result | make test (dec_core_layer_latency, failing) |
| Edge-table stall, irregular weight-4 profile (design review R9) | 99 stalled requests of 34,512 with both frames on one copy, none on two copies; 62,765 cycles against 62,882 | make test (dec_core_r9_one_copy, dec_core_r9_two_copies) |
| Check node array idle at a code change, both orders of GF(64) and GF(256) (target at most 64) | at most 17 cycles from the previous job's last edge, 24 from the end of the previous frame | make test (dec_core_code_switch) |
| Wait of a 16-page frame behind the 27-page frame (design review R14) | 32,310 cycles to stage; the array idles 3,419 cycles between them | make test (dec_core_large_pair_wait) |
| Largest profile (2,728 edges), one noisy frame | matches the model; 78,903 cycles through the Offload top | make test (dec_core_largest, core_largest_frame_offload) |
| Check engine step interval, B = n_m and 2.n_m | n_m / 2 and n_m cycles (n_m = 8, 16, 32) | make test (ecn_interval, ecn_interval_gf64) |
| FB unit row interval, degree 4, B = 2.n_m | n_m cycles | make test (fb_unit_interval) |
| FB unit latency of a lone degree-4 row, n_m = 16, B = 32 | 89 cycles | make test (fb_unit_row_table) |
| VN engine step interval | n_m cycles (n_m = 8 to 32) | make test (vn_engine tests) |
| Former staging, test code (GF(64), N = 256, n_m = 16) | 565 cycles, 544 back to back | make test (sym_former_staging) |
| Former staging, GF(256), N = 512, n_m = 32 | 2,133 cycles, 2,112 back to back | make test (sym_former_staging) |
| Rate recovery throughput | 0.999 beats per cycle | make test (rate_rec_throughput) |
| Encoder, test code, back to back | 703 cycles per job | make test (encoder_cycles) |
| Profile validation, test code / 2,728 edges | 1,942 / 9,553 cycles | make test (profile manager tests) |
| Full completion ring (design review R3) | ring 0 stops at 3 records and 16 held jobs while rings 1 to 3 finish; every held record written once, in order, after software consumes | make test (rings_cq_full_offload) |
| Reconfiguration soak, Inline, 10,000 frames, no bad-profile commits | passed: 198 commits (57 over a held job), 285 refused accesses, 3,852,910 cycles | make soak SOAK_ARGS="--bad-percent 0" (Inline run only) |
| Fixed-point model against float BP at FER 0.01 (target 0.4 dB) | 0.347 dB (BP 1.535 dB, model 1.882 dB Eb/N0), LLR scale 8, offset 6 | make accuracy |
| Line and branch coverage of rtl/ after 14 exclusions (target 90%) | 99.4% of line points, 98.9% of branch points; 136 of 139 cover points hit, so the target fails; run before the last changes to the decoder-core scheduler and the abort paths | make coverage |
| Formal proofs: reference counts, validation, per-ring completion order, sorter output | all proved by k-induction (depths 2 to 4) | make formal |
| Mutants (deliberate test bugs on copies) | 30 rows: 23 killed, 6 proved equivalent, 1 waived | make mutants |
| make test, clean clone, machine shared with other builds | 583 s (tops built in 217 and 281 s, decoder-core testbench in 329 s) | .ci/run |

Synthesis results before placement, ASAP7 slow corner, 480 MHz (period 2,083 ps), with
30% of the period on every port:

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Layout | Measured by |
| --- | --- | --- | --- | --- | --- |
| spb_ecn | 49,111 | 6,757 | +993 | not run | make synth UNIT=spb_ecn |
| spb_former_lane | 8,339 | 1,210 | +1,027 | routed: +636 setup, +21 hold, 0 DRC | make synth / make pnr UNIT=spb_former_lane |
| spb_vn_engine | 17,809 | 2,421 | +1,111 | not run | make synth UNIT=spb_vn_engine |
| spb_vn_unit | 102,152 | 14,125 | +622 | not run | make synth UNIT=spb_vn_unit |
| spb_decision | 16,361 | 2,414 | +1,189 | not run | make synth UNIT=spb_decision |
| spb_sym_former | 131,540 | 18,232 | +900 | not run | make synth UNIT=spb_sym_former |
| spb_msg_mem | 255,811 | 32,736 + 89,376 in macros | +569 | not run | make synth UNIT=spb_msg_mem |
| spb_profile_mgr | 132,171 | 14,976 + 90,429 in macros | +182 | not run | make synth UNIT=spb_profile_mgr |
| spb_regs | 1,006 | 146 | +560 | routed: +421 setup, +11 hold, 0 DRC | make synth / make pnr UNIT=spb_regs |
| spb_dma | 115,679 | 15,542 | +620 | not run | make synth UNIT=spb_dma |
| spb_ring_fe | 32,268 | 4,189 | +176 | not run | make synth UNIT=spb_ring_fe |
| spb_encoder | 100,524 | 13,420 + 7,885 in macros | +842 | not run | make synth UNIT=spb_encoder |
| spb_fb_sched_rom | 445 | 45 | combinational, not timed | not run | make synth UNIT=spb_fb_sched_rom |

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
| Layer latency target of 128 cycles missed (dec_core_layer_latency) | Missed after two attempts. The reads take about 20 cycles, the VN step and multiply 25, the FB unit 58 to 82 from the last input of a row, and the decision and row check about 20. |
| A job behind a long GF(256) frame can wait for acceptance | The core holds four frames and a finished frame keeps its frame until its result leaves in job order, so the array idled about 700 cycles at one code change of a directed run (not in the test list). |
| An abort after a frame is sealed does not squash its remaining layers | The result still reports the abort; the remaining layers finish normally (Microarchitecture, Section 2.4). |
| Frame pairs above 32 pages cannot overlap | Design review R14, open point; the second frame waits for the first frame's output. |
| make coverage is not in CI | A full coverage run builds every testbench and both tops again and took about 1 h 45 min on a shared machine. Three cover points are not hit, so make coverage fails: eight DMA reads in flight, a full burst buffer and a full VN order queue. |
| Checkers of the four shared lane units are not bound in the top builds | Hierarchical verilation compiles these units on their own (see Testing); their checkers run in the unit testbenches. |
| Reconfiguration soak of 10,000 frames not run in full | 10,000 Inline frames passed without bad-profile commits. With bad-profile commits the soak found that jobs completing BAD_PROFILE never released their copy reference; after the fix the short soaks of make test pass on both builds, with and without bad-profile commits, but the 10,000-frame runs were not repeated. Offload ran 4,000 frames without bad-profile commits before the fix. |
| Full-design synthesis not run | The flat spb_inline run exceeded 8 GB in coarse synthesis; spb_fb_unit and spb_layer_sched did not finish ABC in 40 to 50 minutes. Every unit that finished meets 480 MHz. |
| Netlist simulation and start-from-X check not run | Needs fakeram7 simulation models that hold read data. |
| HARQ streams are serialized | The HARQ lock therefore never waits; the cost for back-to-back jobs on different processes is not measured. |
| Formal gaps | Eventual completion, the two-context check engine wrapper and reset under traffic are not proved. |
| Weight-4 edge-limit profile decodes far worse than BP at 3 dB | Seen on a few frames with make accuracy tooling; not diagnosed. |
| Verible formatting not applied | The team layout differs from Verible's default style. |
| Mutant M030 waived | The old-buffer read channel is always idle when a stream starts, by reading of the RTL; not proved. |
