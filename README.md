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
* Decoding with n_m of 8 to 32, step budget up to 2.n_m, two frames decoding and up to
  eight in the core (staging, decoding and waiting for output in job order), convergence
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

Some tests run on models built with `SPB_SYNTH_MACROS` and the behavioural models of the
ASAP7 RAM macros (dv/netlist/macros), in which read data is unknown after a cycle without
a read, as in the platform's own model: the RAM wrapper and DMA testbenches (tbm) and six
top-level tests of both builds (topm). They show that no unit depends on a RAM holding its
read data, which the register arrays of the RTL models do. These models carry no
coverage. Tests start as soon as their model is built, longest first by the seconds in
dv/tests/test_seconds.txt.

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
| make netlist, make xcheck | Gate-level simulation of synthesized units in Icarus with the ASAP7 cell and RAM macro models: a netlist against its RTL on random stimulus, and every unit of dv/netlist/units.txt started from X with its control outputs known after reset (outside CI, needs the OpenROAD flow) |

## Measured Results

Every figure below was measured by the make target named with it. Cycle counts are at
the clock of the design and come from the tests of `make test` unless another target is
named.

| Figure | Value | Measured by |
| --- | --- | --- |
| Throughput, test code, 10 iterations, back to back, Offload top with a 200-cycle memory (target 3,600) | 3,301.4 cycles per codeword over 20 frames | make test (throughput_testcode_offload) |
| Throughput, test code, Inline top at the full stream rate (target 3,600) | 3,301.5 cycles per codeword | make test (throughput_testcode_inline) |
| Throughput, random-structure code with the test code's parameters (no target) | 9,969.9 (Offload) and 9,945.0 (Inline) cycles per codeword | make test (throughput_random_offload, throughput_random_inline) |
| Throughput, test code, decoder core alone | 2,996.0 cycles per codeword | make test (dec_core_throughput) |
| Layer latency, test code, B = 2.n_m (a planning budget of 128 cycles, no target) | 132.2 cycles on average, 158 at most, issue to last result | make test (dec_core_layer_latency) |
| Check node array idle at a code change, decoder core, both orders of GF(64) and GF(256) (target at most 64) | at most 42 cycles; 5 behind a long GF(256) frame | make test (dec_core_code_switch, dec_core_code_switch_long) |
| Check node array idle at a code change at the tops, counted while no frame issues layers (target at most 64) | 0 behind a long GF(256) frame on both builds and in the random sequence of Inline; missed in the random sequence of Offload: 1,887 at the change to a 16-page frame that waits for a contiguous run of pages | make test (code_switch_*, code_switch_random_offload failing) |
| Wait of a 16-page frame behind the 27-page frame (design review R14) | 32,589 cycles to stage; the array idles 3,289 cycles between them | make test (dec_core_large_pair_wait) |
| Edge-table stall, irregular weight-4 profile (design review R9) | 91 stalled requests of 35,168 with both frames on one copy, none on two copies | make test (dec_core_r9_one_copy, dec_core_r9_two_copies) |
| DMA reads in flight at the Offload top (requirement eight) | 8 at a 400-cycle memory latency | make test (dma_reads_in_flight_offload) |
| Completion record write at a 200-cycle memory latency | 205.6 cycles from AW to B, 1,056.5 cycles per job | make test (dma_record_latency_offload) |
| FB unit row interval, degree 4, B = 2.n_m | n_m cycles | make test (fb_unit_interval) |
| Former staging, test code / GF(256) N = 512 n_m = 32 | 573 / 2,141 cycles, 544 / 2,112 back to back | make test (sym_former_staging) |
| Reconfiguration soak, 10,000 frames per build, random commits every 20 to 80 frames with bad-profile commits (target: none lost, duplicated or mismatched) | passed on both builds with this release's RTL: Offload 248 commits (11 bad), 2,963,757 cycles; Inline 248 commits (15 bad), 3,413,425 cycles; every converged frame and encoder output satisfies H | make soak |
| Corner cases: commit over a frame in mid-iteration, maximum puncturing with erased symbols, HARQ saturation, step budget short of n_m | pass on both builds; 180 of 192 LLRs saturated after four transmissions; 340 of 2,979 (Inline) and 525 of 4,560 (Offload) check steps short of n_m | make test (corner_*) |
| Fixed-point model against float BP at FER 0.01 (target 0.4 dB) | 0.350 dB (95% interval 0.268 to 0.435) on a fresh seed family, BP 1.528 dB, model 1.878 dB Eb/N0; 0.347 dB (0.273 to 0.422) on the seeds the LLR scale was chosen on | make accuracy |
| Formal proofs (20 checks) | reference counts, validation, per-ring completion order, sorter output (also with operand costs up to COST_MAX, so sums saturate, depth 3), Inline issue order and output packets: complete k-induction (depths 2 to 4); Inline issue within 8 cycles of acceptance (depth 12), packet end within 5 cycles of its result (depth 3), a ready completion record written within 36 cycles with write responses at most one cycle late (depth 2, full sizes), encoder scans at least 5 cycles apart (depth 2) | make formal |
| Mutants (deliberate test bugs on copies) | 30 rows: 24 caught by their tests (M031 by the cycle watchdog), 6 proved equivalent (M025 with eqy; M010, M013, M017, M020 and M027 with SymbiYosys miters; the miters of M013, M020 and M027 start both copies from reset with free internal state, k-induction depths 8, 1 and 1), none waived | .ci/run (mutants.py run, prove.py) |
| Line and branch coverage of rtl/ | 99.5% of line points (1,458 of 1,465) and 99.0% of branch points (2,078 of 2,100) after the listed exclusions; 150 of 151 cover points hit, the full VN order queue listed as a known miss | make coverage |
| CI steps, clean clone, 8 cores shared with the two 10,000-frame soaks, gate-level checks and a layout | lint 115 s, elab 321 s, test 2,494 s, coverage 3 s, formal 213 s, mutants 278 s, mutant proofs 224 s; 3,653 s in all (the run predates the last change of the code-change measurement and the known-failure list) | .ci/run |

Synthesis results before placement, ASAP7 slow corner, 480 MHz (period 2,083 ps), with
30% of the period on every port. Each was measured by `make synth UNIT=<unit>`.

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Layout |
| --- | --- | --- | --- | --- |
| spb_fb_unit (whole, 6 check engines) | 308,939 | 41,913 + 40 fakeregfile_128x64 | +324 | not run |
| spb_fb_pick | 2,888 | 313 | +100 | routed, 3,394 cells, 351 um2: setup +30 (slow) and +454 (fast), hold +8 (slow) and +46 (fast), 0 DRC |
| spb_fb_rows | 7,569 | 964 | +1,029 | not run |
| spb_fb_out | 17,178 | 2,368 | +240 | not run |
| spb_ecn | 45,412 | 6,175 | +942 | not run |
| spb_former_lane | 8,339 | 1,210 | +1,027 | routed: +636 setup, +21 hold, 0 DRC |
| spb_sym_former | 119,248 | 16,809 | +999 | not run |
| spb_gf_perm | 8,281 | 1,170 | +682 | routed, 9,872 cells, 1,319 um2: setup +332 (slow) and +740 (fast), hold +20 (slow) and +47 (fast), 0 DRC |
| spb_vn_engine | 17,809 | 2,421 | +1,111 | not run |
| spb_vn_unit | 102,152 | 14,125 | +622 | not run |
| spb_decision | 16,361 | 2,414 | +1,189 | routing not finished in 90 min |
| spb_dec_hold | 828 | 83 + 16 fakeregfile_128x64 | +556 | not run |
| spb_layer_sched (whole, 8 frames) | 301,140 | 42,140 + 28 fakeregfile_128x64 | -117 (register to register +820) | not run |
| spb_layer_retire | 7,376 | 944 | +601 | not run |
| spb_layer_issue | 68,459 | 9,443 | +242 | not run |
| spb_edge_fetch | 21,919 | 3,068 | +910 | not run |
| spb_c2v_write | 8,825 | 847 | +309 | not run |
| spb_former_write | 1,545 | 2 fakeregfile_128x64 in macros | +410 | not run |
| spb_dec_buf | 6,426 | 670 + 2,247 in macros (8 fakeregfile_128x64) | +1,053 | not run |
| spb_frame_table | 12,286 | 1,677 | +718 | not run |
| spb_page_alloc | 1,827 | 222 | +1,165 | not run |
| spb_msg_mem | 255,811 | 32,736 + 89,376 in macros | +569 | not run |
| spb_profile_mgr | 94,109 | 10,210 + 92,115 in macros | +201 | not run |
| spb_prof_etab | 60,674 | 5,637 + 89,376 in macros | +397 | not run |
| spb_prof_validate | 12,274 | 1,677 + 2,739 in macros | +742 | not run |
| spb_prof_scan | 7,933 | 1,101 + 1,685 in macros | +444 | not run |
| spb_regs | 1,006 | 146 | +560 | routed: +421 setup, +11 hold, 0 DRC |
| spb_dma | 23,289 | 3,187 + 2,013 in macros | +501 | hold repair stops at the buffer limit |
| spb_ring_fe | 31,982 | 4,166 | +129 | not run |
| spb_burst_fe | 6,259 | 935 + 1,445 in macros | +542 | not run |
| spb_encoder | 100,524 | 13,420 + 7,885 in macros | +842 | not run |

Layouts were run by `make pnr UNIT=<unit>`, with setup and hold at the slow and fast
corners. The rows of spb_layer_sched, spb_dec_buf, spb_frame_table, spb_page_alloc,
spb_dma and the profile manager were synthesized from the released RTL, spb_former_write
and spb_layer_retire with four frames, and the others before this release's last changes
(eight frames, the message address add of spb_c2v_write). Those changes reach the other
units only through package widths, apart from spb_c2v_write. spb_gf_perm and spb_fb_pick
were laid out before the package change to eight frames, which moves the fields of the
edge tag but keeps its width.

`make xcheck` synthesizes the units below, starts every flop at X in Icarus and checks
that every listed control output is known after reset. All ten pass; `make netlist`
compared the netlists of spb_offload_cpl and spb_dma with their RTL over 3,000 cycles of
random stimulus without a mismatch, before the last change to spb_dma (its read beat
register).

| Unit | Cells | Icarus, 68 cycles from X |
| --- | --- | --- |
| spb_regs | 1,006 | 0.3 s |
| spb_offload_cpl | 13,005 | 2.1 s |
| spb_ring_cq | 27,005 | 5.0 s |
| spb_dma | 23,289 | 5.4 s |
| spb_ring_fe | 31,982 | 3.5 s |
| spb_burst_fe | 6,259 | 0.6 s |
| spb_job_router | 21,187 | 2.1 s |
| spb_inline_io | 25,168 | 2.6 s |
| spb_offload_io | 81,063 | 9.2 s |
| spb_ctrl | 96,566 | 18.8 s |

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
| A job can wait for message pages while the other slot's frame issues alone | The code-change tests count idle cycles at the check node array only while no frame issues layers. When the frames decoding and staged ahead hold the message memory, the next frame waits for pages and the array idles between the remaining frame's layers (94 such cycles in code_switch_random_offload), which the tests do not count. |
| Frame pairs above 32 pages cannot overlap | Design review R14; the second frame stages when the first finishes decoding (dec_core_large_pair_wait). Pages return out of job order, so free pages can also split into short runs that hold back a large frame; this was not measured on its own. |
| spb_layer_sched misses timing by 117 ps; full-design synthesis not run | The path from the C2V tag input to the message memory write outputs runs through the frame select and base add of spb_c2v_write and gets 40% of the period under the port constraints (register to register +820 ps). With four frames it missed by 11 ps after two attempts; eight frames lengthen the frame select. A register stage on the C2V write port would close it. Neither top has been synthesized whole. |
| Column weights kept as a per-slot copy | An edge-table entry uses all 32 bits (link, layer and row ends, coefficient, column); carrying the 2-bit weight code needs 16 more bits per edge-table word. |
| Profile manager edge-table selects and copy headers in flops | spb_prof_etab (60,674 of the profile manager's 94,109 cells) keeps five 256-bit 16:1 read selects, because merging the validation and EDGE_DATA channels would lengthen EDGE_DATA wait states past the specified four cycles. The 16 copy headers answer register reads without wait states. Validation takes 800 to 1,400 cycles longer than before its per-column RAM. |
| FB unit stores take 320 fakeregfile_128x64 macros | Each row owns fixed regions in five banks; a slot table would save about 17% of the macro area. |
| Completion record writes and HARQ streams are one at a time | Measured within the throughput target (a record write takes 206 cycles at a 200-cycle latency); the HARQ lock wait path was removed because streams are serialized. |
| Weight-4 columns lose about 0.7 dB against BP | Algorithm, Section 10: the max-log arithmetic has no correction of the listed costs, and the offset cannot recover it (a float min-sum decoder shows the same loss). |
| Accuracy intervals reach past 0.4 dB | With 5,000 frames per point the 95% interval of the gap is 0.268 to 0.435 dB; more frames would resolve it. |
| Layout of most units not run | See Implementation. spb_dma stops in hold repair at the buffer limit (1,773 endpoints, worst -80 ps after clock tree synthesis) after two attempts: every input carries a minimum delay of 5% of the period against the unit's own clock insertion delay. spb_decision did not finish detailed routing within 90 minutes on a shared machine. |
| Full top not simulated as a netlist | make netlist and make xcheck run units only; a flat top of about 4.5 million cells would need about 2.5 hours of synthesis and about 50 GB to compile in Icarus. The control-output lists of dv/netlist/units.txt are written by hand, and the netlist comparison uses random stimulus. |
| Read data of the RAM wrappers is not held with macros (ram_macros_hold) | The wrappers promise read data only in the cycle after the read (Microarchitecture, Section 4); the register arrays hold it, the macro models do not. The top-level tests on the macro models pass. |
| VN order queue never fills | The queue has 16 entries, but at most 9 are held in the tests (four engines with two edges each and the bypass register). The cover point stays in the list as a known miss; unreachability is argued, not proved. |
| Mutant proof M020 keeps assumptions on its surroundings | The miters start from reset without assumptions on internal state. M020 still assumes edge-table and GF-table response timing and table contents, which the encoder checker asserts in simulation; M013 assumes rows of at least two edges, which validation enforces. |
| Formal bounds at small settings | The completion-queue progress bound is proved with write responses at most one cycle late (simulation checks the stall-based form at any latency); the sorter saturation proof runs at GF(64) with n_m = 8. |
| CI over its half-hour aim | The last run took 3,653 s (61 min) on a machine shared with two soaks and gate-level checks. make test dominates (2,494 s): the two top builds take about 15 minutes each under that load, and the two random-structure throughput tests (about 1,250 s each) and the random code-change tests (about 1,100 s each) follow them on the critical path. A replay of the measured test times with eight workers gives about 2,010 s for make test. |
| Verible layout | Verible aligns each comment-separated group of a port list on its own and cannot express continuation lines that start with the operator or aligned typedef names, so the RTL follows Verible's layout. |
| Repeated port lists | The duplicate finder pairs the two tops' signal declarations, the I/O blocks' port lists, testbench instance connections, the thin per-macro simulation wrappers and the environment of the two completion-queue proofs. |
