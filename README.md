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
* Software aborts at every stage, reset in mid-traffic, and commits under traffic at any
  stage of the jobs in flight.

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
| dv/coverage/ | Coverage exclusions with reasons (coverage.vlt), the coverage data writer and the list of cover points |
| dv/tests/cases/ | Generated test profiles and their generators |
| dv/scripts/ | Test runner, lint, coverage, mutants, accuracy, H check and Verible options |
| dv/formal/ | SymbiYosys proofs and the equivalence proofs of mutants (eqy and miters) |
| syn/ | ASAP7 implementation scripts |

## Testing

The test command is

```
make test
```

It builds every unit testbench and both tops with Verilator (make rules in the Makefile)
and runs the test list (dv/tests/testlist.txt) on fixed seeds with assertions on and
random initial state. Every model is built with line and user (cover point) coverage, and
every test leaves its coverage data in the build folder for `make coverage`. The run ends
with one line `N passed, M failed`, where M counts unexpected failures. A test listed in
dv/tests/known_failures.txt is reported as KNOWN only when it fails with the failure
message given on its line; any other failure of a listed test fails the run.
SPB_BUILD_DIR sets the build folder (build/ by default), and COVERAGE=0 builds without
coverage.

The tops and the decoder-core testbench are built with Verilator's hierarchical
verilation: the units listed in dv/harness/hier.vlt (FB unit, VN unit, operand gather,
decision) and dv/tb/dec_core/hier.vlt are compiled once and shared by their eight
instances. A bound checker would land on such a unit's port-only stub, so the checkers of
these four units and of the FB unit's store, row and output modules run in their unit
testbenches only. The checkers of the modules inside them (check engine, sorter, VN
engine) run in the top builds too. Both tops take their checkers of the shared modules
from one list (dv/checkers/checkers_common.f).

Every converged frame and every encoder output of a top-level test is checked against H
over GF(2^m) with galois (dv/scripts/h_check.py) as the last step of the test. A decode
returns only its information bits, so the check takes the model's codeword after the
design's output has matched the model bit for bit.

CI runs `.ci/run`, which installs galois and runs the targets below in this order.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both builds, waivers in rtl/lint/verilator.vlt and dv/scripts/lint.sh with reasons; Verible layout of every RTL and checker file (options in dv/scripts/verible_format.flags, `make format` applies them); the schedule ROM against its generator |
| make elab | Yosys read_slang on both builds; fails on a latch, loop, undriven or multiply driven net, or an initial value |
| make test | Unit and top-level tests |
| make coverage | Merges the data of make test with verilator_coverage; fails under 90% of line or branch points or on a cover point of dv/coverage/cover_points.txt not hit |
| make formal | SymbiYosys proofs (see Measured Results) |
| mutants.py check, run | Deliberate one-line RTL test bugs from dv/mutants/mutants.tsv, each applied to a copy and run against its test; the run fails on a row whose line moved, that does not build or whose test times out on the wall clock |
| prove.py | Equivalence proofs of the equivalent mutants |
| make soak | Reconfiguration soak of 10,000 frames on both builds (outside CI) |
| make accuracy | Fixed-point model against floating-point BP, 5,000 frames per point (outside CI) |
| make synth, make pnr | ASAP7 flow (see Implementation, outside CI) |

## Measured Results

Every figure below was measured by the make target named with it. Cycle counts are at
the clock of the design and come from the tests of `make test` unless another target is
named.

| Figure | Value | Measured by |
| --- | --- | --- |
| Throughput, test code, 10 iterations, back to back, Offload top with a 200-cycle memory (target 3,600) | 3,303 cycles per codeword over 20 frames | make test (throughput_testcode_offload) |
| Throughput, test code, Inline top at the full stream rate (target 3,600) | 3,297 cycles per codeword | make test (throughput_testcode_inline) |
| Throughput, random-structure code with the test code's parameters (no target) | 9,972 (Offload) and 9,978 (Inline) cycles per codeword | make test (throughput_random_offload, throughput_random_inline) |
| Throughput, test code, decoder core alone | 3,007 cycles per codeword | make test (dec_core_throughput) |
| Layer latency, test code, B = 2.n_m (a planning budget of 128 cycles, no target) | 132.2 cycles on average, 162 at most, issue to last result | make test (dec_core_layer_latency) |
| Check node array idle at a code change, decoder core, both orders of GF(64) and GF(256) (target at most 64) | at most 20 cycles | make test (dec_core_code_switch) |
| Check node array idle at a code change at the tops (target at most 64) | missed: 594 (Offload) and 476 (Inline) behind a long GF(256) frame, 148 and 17,097 in random sequences, 1,489 in the decoder core | make test (code_switch_*, dec_core_code_switch_long, failing) |
| Wait of a 16-page frame behind the 27-page frame (design review R14) | 32,310 cycles to stage; the array idles 3,422 cycles between them | make test (dec_core_large_pair_wait) |
| Edge-table stall, irregular weight-4 profile (design review R9) | 99 stalled requests of 34,512 with both frames on one copy, none on two copies | make test (dec_core_r9_one_copy, dec_core_r9_two_copies) |
| DMA reads in flight at the Offload top (requirement eight) | 8 at a 400-cycle memory latency | make test (dma_reads_in_flight_offload) |
| Completion record write at a 200-cycle memory latency | 208 cycles from AW to B, 928 cycles per job | make test (dma_record_latency_offload) |
| FB unit row interval, degree 4, B = 2.n_m | n_m cycles | make test (fb_unit_interval) |
| Former staging, test code / GF(256) N = 512 n_m = 32 | 573 / 2,141 cycles, 544 / 2,112 back to back | make test (sym_former_staging) |
| Reconfiguration soak, 10,000 frames per build, random commits every 20 to 80 frames with bad-profile commits (target: none lost, duplicated or mismatched) | passed on both builds: Inline 252 commits, 3,223,511 cycles; Offload 247 commits, 3,478,424 cycles; run on the tree before the storage changes of the decoder core and the job path | make soak |
| Corner cases: commit over a frame in mid-iteration, maximum puncturing with erased symbols, HARQ saturation, step budget short of n_m | pass on both builds; 180 of 192 LLRs saturated after four transmissions; 340 of 2,979 (Inline) and 525 of 4,560 (Offload) check steps short of n_m | make test (corner_*) |
| Fixed-point model against float BP at FER 0.01 (target 0.4 dB) | 0.350 dB (95% interval 0.268 to 0.435) on a fresh seed family, BP 1.528 dB, model 1.878 dB Eb/N0; 0.347 dB (0.273 to 0.422) on the seeds the LLR scale was chosen on | make accuracy |
| Formal proofs | reference counts, validation, per-ring completion order, sorter output, Inline issue order and output packets: complete k-induction (depths 2 to 4); Inline issue within 8 cycles of acceptance (depth 12) and packet end within 5 cycles of its result (depth 3) at small sizes | make formal |
| Mutants (deliberate test bugs on copies) | 30 rows: 24 caught by their tests (M031 by the cycle watchdog), 6 proved equivalent (M025 with eqy, five with SymbiYosys miters), none waived | .ci/run (mutants.py run, prove.py) |
| Line and branch coverage of rtl/ | 99.5% of line points and 98.9% of branch points after 14 exclusions; 144 of 146 cover points hit, two listed as known misses | make coverage |
| CI steps, clean clone, 8 cores shared with a second make test | lint 115 s, elab 332 s, test 1,722 s, coverage 4 s, formal 199 s, mutants 160 s, mutant proofs 244 s; 2,782 s in all (the run predates the fix of the cover point list, and its coverage step failed on it) | .ci/run |

Synthesis results before placement, ASAP7 slow corner, 480 MHz (period 2,083 ps), with
30% of the period on every port. Each was measured by `make synth UNIT=<unit>`.

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Layout |
| --- | --- | --- | --- | --- |
| spb_fb_unit (whole, 6 check engines) | 308,939 | 41,913 + 40 fakeregfile_128x64 | +324 | not run |
| spb_fb_pick | 2,888 | 313 | +100 | not run |
| spb_fb_rows | 7,569 | 964 | +1,029 | not run |
| spb_fb_out | 17,178 | 2,368 | +240 | not run |
| spb_ecn | 45,412 | 6,175 | +942 | not run |
| spb_former_lane | 8,339 | 1,210 | +1,027 | routed: +636 setup, +21 hold, 0 DRC (make pnr) |
| spb_sym_former | 119,248 | 16,809 | +999 | not run |
| spb_gf_perm | 8,281 | 1,170 | +682 | not run |
| spb_vn_engine | 17,809 | 2,421 | +1,111 | not run |
| spb_vn_unit | 102,152 | 14,125 | +622 | not run |
| spb_decision | 16,361 | 2,414 | +1,189 | not run |
| spb_dec_hold | 828 | 83 + 16 fakeregfile_128x64 | +556 | not run |
| spb_layer_retire | 7,039 | 901 | +343 | not run |
| spb_layer_issue | 68,459 | 9,443 | +242 | not run |
| spb_edge_fetch | 21,919 | 3,068 | +910 | not run |
| spb_c2v_write | 8,825 | 847 | +309 | not run |
| spb_former_write | 45,294 | 6,274 | +250 | not run |
| spb_dec_buf | 162,172 | 23,875 | +460 | not run |
| spb_msg_mem | 255,811 | 32,736 + 89,376 in macros | +569 | not run |
| spb_profile_mgr | 132,459 | 15,046 + 90,429 in macros | +247 | not run |
| spb_regs | 1,006 | 146 | +560 | routed: +421 setup, +11 hold, 0 DRC (make pnr) |
| spb_dma | 22,745 | 3,093 + 2,013 in macros | +623 | not run |
| spb_ring_fe | 31,982 | 4,166 | +129 | not run |
| spb_burst_fe | 6,259 | 935 + 1,445 in macros | +542 | not run |
| spb_encoder | 100,524 | 13,420 + 7,885 in macros | +842 | not run |

The figures of spb_vn_engine, spb_vn_unit, spb_decision, spb_msg_mem, spb_encoder,
spb_former_lane and spb_regs were measured before this release's changes to other units
and their own RTL is unchanged apart from layout.

## Implementation

Implementation uses the OpenROAD flow with ASAP7 from one configuration (syn/config.mk)
and one constraint file (syn/constraint.sdc). The clock is 480 MHz. Every port except the
clock has a maximum delay of 30% of the period and a minimum delay of 5% on inputs and
zero on outputs. There are no other timing exceptions. `make synth UNIT=<module>`
synthesizes one unit and `make pnr UNIT=<module>` takes it to routing, checking setup and
hold at the slow and fast corners, unrouted nets and router DRC. A design past 40,000
cells is laid out unit by unit. The flow runs in a folder outside the repository, named
by `SYN_WORK`. For synthesis, `spb_ram` maps every array over 4,096 bits to ASAP7 fakeram
macros and `spb_ram_1r1w` to fakeregfile macros when `SPB_SYNTH_MACROS` is defined. The
check engine keeps its own hierarchy in synthesis (keep_hierarchy).

## Known Issues

The items below are open. Tests that fail are listed in dv/tests/known_failures.txt
with their failure messages and do not fail `make test`.

| Item | Reason |
| --- | --- |
| Code-change target missed at the tops (code_switch_behind_gf256_*, code_switch_random_*, dec_core_code_switch_long) | The core holds four frames, and a finished frame keeps its frame identifier and pages until its output leaves in job order, so a job behind a long GF(256) frame waits to stage. The fix needs more frame identifiers (a wider frame field of the 64-bit edge tag) or a result store between the frame table and the output stage. |
| Frame pairs above 32 pages cannot overlap | Design review R14; the second frame waits for the first frame's output. |
| Full-design synthesis not run; spb_layer_sched does not finish synthesis | About 60 Kbit of register arrays remain in the scheduler: the decision buffers (4 frames x 8 banks x 128 x 8), the lane-queue head registers and the inverse tables. The decision buffer needs write combining to go into a RAM, because the former writes columns out of order. |
| Column weights kept as a per-slot copy | Now in a 1R1W RAM without the wide shifter; carrying them with the edge word needs 16 more bits in every edge-table word. |
| Profile manager storage in flops | spb_prof_scan bitmaps, spb_prof_etab read selects and the 16 headers stay in flops (132,459 cells). |
| FB unit stores take 320 fakeregfile_128x64 macros | Each row owns fixed regions in five banks; a slot table would save about 17% of the macro area. |
| Acceptance of an Inline burst header has no skid register | TREADY comes from registers only and the header lookup takes one cycle, so acceptance takes two cycles per job. |
| Completion record writes and HARQ streams are one at a time | Measured within the throughput target (a record write takes 208 cycles at a 200-cycle latency); the HARQ lock wait path was removed because streams are serialized. |
| Weight-4 columns lose about 0.7 dB against BP | Algorithm, Section 10: the max-log arithmetic has no correction of the listed costs, and the offset cannot recover it (a float min-sum decoder shows the same loss). |
| Accuracy intervals reach past 0.4 dB | With 5,000 frames per point the 95% interval of the gap is 0.268 to 0.435 dB; more frames would resolve it. |
| Soak figures predate this release's RTL changes | The 10,000-frame soaks ran before the storage changes of the decoder core and the job path; the short soaks of make test pass on this release. |
| Mutants M013, M020 and M027 proved by SymbiYosys miters | eqy cannot take the input assumptions of M013 and M020 or match the reset value of M027; M020 still assumes an empty pipeline at start. |
| No progress bound on the Offload completion queue | The bounded progress proofs cover the Inline sequencer and the output packet stage. |
| Netlist simulation, start-from-X check and layout of most units not run | Needs full-design synthesis and fakeram simulation models. |
| CI over its half-hour aim | The last run took 2,782 s (46 min) on a machine shared with a second make test; make test dominates (1,722 s), with its coverage-instrumented models and the long throughput and code-change tests at the tops. |
| Two cover points not hit: a full VN order queue and a full burst buffer | No test of the list fills them; dv/coverage/cover_points.txt lists them as known misses, which make coverage reports without failing. |
| Sorter proof not run with costs that reach saturation | The sorter proof keeps its small cost range. |
| Verible layout | Verible aligns each comment-separated group of a port list on its own and cannot express continuation lines that start with the operator or aligned typedef names, so the RTL follows Verible's layout. |
| Repeated port lists | The duplicate finder pairs the two tops' signal declarations, the I/O blocks' port lists and the testbench instance connections. |
