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

## Release

This tree is the candidate for release 1.0. Every feature of the requirements is built
and runs in `make test`, no test shows data corruption or a hang, and every target is
met or listed with its best figure under Known Issues. The code-change target is met at
both tops under the rule of Verification, Section 5.1. make synth and netlist_top ran
on this RTL. It is not yet release 1.0, because `make pnr` has not laid out the whole
unit list on this RTL (see Implementation), the 10,000-frame soak has not run on this
RTL, and spb_encoder keeps 894 cells of glue outside its laid-out sub-units.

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
| doc/verification.rst | Every feature, target and rule traced to the test or make target that checks it, with its status |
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

The scripts (Python, shell, Tcl and make files) hold the lines below.

| Folder | Scripts | Lines |
| --- | --- | --- |
| .ci/ | run | 149 |
| dv/formal/mutants/ | prove.py | 141 |
| dv/netlist/ | netlist.py | 494 |
| dv/scripts/ | accuracy.py, bp_ref.py, check_codes.py, check_regs_header.py, ci_estimate.py, elab.ys, equiv.sh, formal.sh, h_check.py, lint.sh, model_vs_galois.py, mutants.py, run_coverage.py, run_model_selftest.py, run_tests.py, spb_code.py | 3,416 |
| dv/tests/cases/ | gen_codes.py, gen_squash_code.py | 882 |
| rtl/ | spb_fb_sched_rom.py | 158 |
| syn/ | config.mk, flow.sh, hier.py, hier_model.tcl, hier_sta.tcl, report.tcl | 1,207 |
| top folder | Makefile | 273 |
| all | | 6,720 |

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
dv/tests/known_failures.txt is reported as KNOWN only when it prints at least one FAIL
line and the expression on its line matches every FAIL line it prints; any other
failure of a listed test fails the run. make formal applies the same rule to
dv/formal/known_failures.txt: every failed assertion and every unreached cover must
match.
SPB_BUILD_DIR sets the build folder (build/ by default), and COVERAGE=0 builds without
coverage.

Both tops are built once, with `SPB_SYNTH_MACROS` and the behavioural models of the
ASAP7 RAM macros (dv/netlist/macros), so every top-level test runs on the arrays that
synthesis maps to. Read data of these models is unknown after a cycle without a read, as
in the platform's own model, so the tests show that no unit depends on a RAM holding its
read data. The RAM wrapper and DMA testbenches are also built that way, without coverage
(tbm). Arrays of 4,096 bits or less stay in registers in the tops, so the register
branch of spb_ram and spb_ram_1r1w is covered by the tops as well as by the unit
testbenches. The macro choice of the wrappers is evaluated only at elaboration and is
left out of the coverage figures (dv/coverage/coverage.vlt). Tests start as soon as
their model is built, longest first by the seconds in dv/tests/test_seconds.txt. The
models are built in the order of their tests' total seconds, so the two tops go first.
Half the cores (at least two) build at once, and the tops compile with up to four jobs
each, fewer on a machine of fewer cores.

The tops and the decoder-core testbench are built with Verilator's hierarchical
verilation: the units listed in dv/harness/hier.vlt (FB unit, VN unit, operand gather,
decision) and dv/tb/dec_core/hier.vlt (FB unit, VN unit, operand gather) are compiled
once and shared by their eight instances. A bound checker would land on such a unit's port-only stub, so the checkers of
these four units and of the FB unit's store, row and output modules run in their unit
testbenches only. The checkers of the modules inside them (check engine, sorter, VN
engine) run in the top builds too. Both tops take their checkers of the shared modules
from one list (dv/checkers/checkers_common.f).

Every converged frame and every encoder output of a top-level test is checked against H
over GF(2^m) with galois (dv/scripts/h_check.py) as the last step of the test. A decode
returns only its information bits, so the check takes the model's codeword after the
design's output has matched the model bit for bit.

CI runs `.ci/run`, which installs ccache and galois and starts make test at once. Lint
and elab run beside it at low priority, and make formal and prove.py beside it at normal
priority, because their wall-clock limits (600 s a check, 1,800 s a proof) are many
times their length. make coverage, the mutant table check and the mutant run follow make
test. Every step is sized from nproc, which follows the CPU affinity, so
`taskset -c 0,1 bash .ci/run` runs the 2-core case (two test workers, two build slots,
one formal check and one proof at a time, two mutants at a time). Every model compiles
through ccache (build/ccache), and a mutant copy builds with the test step's flags,
coverage included, so every file its mutation leaves unchanged comes from the cache.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on both builds side by side, waivers in rtl/lint/verilator.vlt and dv/scripts/lint.sh with reasons; Verible layout of every RTL and checker file (options in dv/scripts/verible_format.flags, `make format` applies them); the schedule ROM against its generator; the register offsets, fields and interrupt bits of sw/spb_regs.h against the register tables of the Interface Specification, Section 3 (dv/scripts/check_regs_header.py) |
| make elab | Yosys read_slang on both builds side by side; fails on a latch, loop, undriven or multiply driven net, or an initial value |
| make test | Unit and top-level tests |
| make coverage | Merges the data of make test with verilator_coverage; fails under 90% of line or branch points or on a cover point of dv/coverage/cover_points.txt not hit |
| make formal | SymbiYosys proofs (see Measured Results) |
| mutants.py check, run | Deliberate one-line RTL test bugs from dv/mutants/mutants.tsv, each applied to a copy and run against its test on a model of its own, built with the test step's flags through the compiler cache; the run fails on a row whose line moved, that does not build or whose test times out on the wall clock |
| prove.py | Equivalence proofs of the equivalent mutants |
| make measure | Long measurements without a target (dv/tests/measurelist.txt, outside CI) |
| make soak | Reconfiguration soak of 10,000 frames on both builds (outside CI) |
| make accuracy | Fixed-point model against floating-point BP, 5,000 frames per point (outside CI) |
| make synth, make pnr | ASAP7 flow: both tops synthesized block by block and timed linked in OpenSTA, or one unit; layout of the units of syn/units.txt, or one unit (see Implementation, outside CI) |
| make xcheck | Gate-level simulation of synthesized units in Icarus with the platform's ASAP7 cell models and the RAM macro models: every unit of dv/netlist/units.txt started from X with its control outputs known after reset, the tops from their block netlists with the lane blocks as stand-ins (outside CI, needs the OpenROAD flow) |
| make netlist_top | One top-level test of the harness on a top built in Verilator from the block netlists of make synth, with the platform's combinational cell models and the flop models of dv/netlist/asap7_flops.v, without checkers or coverage (outside CI) |

The tests below were moved from make test to `make measure`, because they measure a
figure without a target or repeat a target at length. Every target and feature they
touch keeps a shorter check in make test, named in the last column.

| Test | Reason for the move | Check kept in make test |
| --- | --- | --- |
| throughput_random_offload, throughput_random_inline | Figure without a target (random-structure code, about 1,250 s each) | throughput_testcode_offload, throughput_testcode_inline |
| offload_slow_memory | Repeats the test-code throughput target over 32 jobs at a 200-cycle memory latency (about 220 to 500 s) | throughput_testcode_offload (12 frames at the same latency) |
| throughput_testcode_offload, throughput_testcode_inline at 22 frames | Repeat the test-code target at the length of the earlier figures | the same tests at 12 frames |

The four test-code throughput tests (throughput_testcode_offload,
throughput_testcode_inline, throughput_testcode_lat500_offload and
throughput_testcode_harq_offload) run 12 frames in make test, of which the last 10 are
counted, instead of 22. A 12-frame run reads 4.4 to 13.3 cycles per codeword below a
22-frame run of the same test (Offload top 3,311.7 against 3,319.2, 500-cycle memory
3,301.1 against 3,314.4, HARQ combining 3,308.9 against 3,318.5, Inline top 3,309.2
against 3,313.6), against a margin of about 290 cycles to the target. At the Offload
top 8 frames gave 3,293.5, 12 gave 3,311.7 and 16 gave 3,312.3, and the frames after
the sixteenth take about 3,335 cycles each, for a reason not found.
corner_commit_mid_frame runs its long frame to 20 iterations instead of 40, which still
holds the old copy for about 8,000 cycles after the commit. ring_cq_rebase_offload ends
its rebase window 1,000 cycles after the last held job's output is written, instead of
after a fixed 40,000 cycles (13,335 cycles instead of 47,587). model_vs_galois computes
one product and one solve per profile on a compiled field, and the model self-test
builds at -O1.
The short soaks of make test (`--short 1`) load one copy of a one-page code per slot
before the traffic, each full rewrite under traffic changes the slot's field, and each
commit waits for a frame in flight; make soak runs without it.
status_idle_fetch_offload runs 16 rounds per phase, so each delay of 0 to 15 cycles from
the doorbell to the cleared CTRL.ENABLE is covered once. The two abort sweep tests
(dec_core_stage_abort_sweep_a and _b) run the frames once from reset to the slot grant
and fork the simulation there, one copy per offset, instead of one run from reset per
offset (about 206 s of CPU time instead of about 580 s).

code_switch_random_offload stays in make test at full length. code_switch_random_inline
(shortened to five jobs) and code_switch_fragment_inline are in make test again, because
they fail as listed known failures and a failing test stays in the suite. The code-change
target itself is measured at both tops by code_switch_field_* (the test code to GF(256)
N = 512 at n_m = 16 and back, n_m 16 to 32 and back) and code_switch_code_* (another
GF(64) polynomial, N = 682 with weight-4 columns, and back), each beside a control
stream of the same length that keeps one code (Verification, Section 5.1).
e2e_large_frames_offload and e2e_large_frames_inline stay in make test at full length.
With the moves above, the Inline one is the only top-level test of the Inline build that
decodes GF(64) frames of several pages at n_m = 32 and with column weight 4.

Clean-clone runs of `.ci/run` measured the aims of half an hour on 8 cores and 100
minutes on 2. The 8-core run, on this release's final RTL and tests, took 1,144 s (19
minutes) on the whole machine with nothing else running. The 2-core run (`taskset -c 0,1
bash .ci/run`) took 4,124 s (69 minutes), on the RTL before the slot register change and
three fewer tests, while the other six cores ran another CI run and a layout. Its
coverage step failed on two exclusions of dv/coverage/coverage.vlt whose lines the
completion-queue change had moved, and it passed on the same data once they were
corrected. Package installation is included in both. The table below gives each step; lint and elab run beside make test at low
priority, and make formal and prove.py beside it at normal priority.

| Step | 8 cores (measured) | 2 cores (measured) |
| --- | --- | --- |
| lint | 393 s, beside make test | 933 s, beside make test |
| elab | 718 s, beside make test | 1,571 s, beside make test |
| formal | 217 s, beside make test | 542 s, beside make test |
| mutant proofs | 139 s, beside make test | 225 s, beside make test |
| make test | 1,052 s (265 passed, 6 known, 0 failed) | 3,955 s (262 passed, 6 known, 0 failed) |
| coverage | 4 s | 4 s (failed, see above) |
| mutant table and mutant run | 84 s (25 killed, 6 equivalent rows not simulated) | 161 s |
| total | 1,144 s (19 minutes) | 4,124 s (69 minutes) |

`dv/scripts/ci_estimate.py` replays the scheduling of make test and the CI lanes over the
CPU seconds of dv/tests/test_seconds.txt; it gives 1,044 s on 8 cores and 4,133 s on 2.

The unit testbenches compile at -O1 with their construction code at -O0, as the tops
do, because -O2 costs far more to build and gains little or nothing in the tests. The
table below gives three models measured both ways and one long test of each, in CPU
seconds.

| Model | Build at -O2 | Build at -O1 | Test | Test at -O2 | Test at -O1 |
| --- | --- | --- | --- | --- | --- |
| fb_unit | 677 s | 391 s | fb_unit_mix | 17.5 s | 12.5 s |
| ecn | 263 s | 142 s | ecn_cfg_mix | 16.7 s | 16.7 s |
| profile_mgr | 131 s | 86 s | pm_random_a | 8.8 s | 9.9 s |

The H check computes the syndromes in galois's python-calculate mode over the edges of H,
because galois's default mode compiles the field and the matrix product with numba in
every test. It took 4.1 s of CPU time instead of 9.9 s on the five frames of
e2e_testcode_offload.

The progress proofs of `make formal` count only the cycles in which the environment
offers what the unit waits on, and leave stalls, aborts and error responses free. Their
assumptions and depths are given below.

| Proof | Assumptions | Sizes | Depth |
| --- | --- | --- | --- |
| ring_cq progress | jobs accepted only with room in their ring; completions name an open job; a write response only for a record whose two beats were sent; CQ_BASE and CQ_SIZE written only while the ring is stopped; rings stop, restart and fill, writes fail, and the command, beats and responses stall freely; the wait counts while the ring runs with room at CQ_TAIL or with CQ_TAIL at an index written since the last base or size write | 4 rings, 16 jobs each, 4 writes in flight (full), completion rings of 4 to 4,096 entries | k-induction, depth 2; prog_cover reaches 16 |
| out_packet progress | a result with data has ceil(bits/64) beats (1 to 128, every bit count of the result port), offered only for the open result, with out_last on the last; sink and source stall freely | up to 128 data beats | k-induction, depth 3; bound reached at 32 data beats |
| inline_seq progress | jobs arrive after their burst has ended, with beats stored unless failed; rate recovery runs one job at a time, returns 1 to 16 LLR beats with the last no earlier than the last transmitted beat, then done; aborts, failures, length errors, sj_busy and every ready free; a burst-buffer beat is required only while the sequencer reads a burst | JOB_DEPTH 2 (as in the Inline top), bursts of at most 16 beats | k-induction, depth 2; bound 53 = 1 + max(2B + 3 + max(3, B + 1), max(5, R + 4) + max(3, 2B - 1)) for bursts of B and rate-recovery outputs of R beats; prog_cover reaches 10 of 11 at two beats |

## Measured Results

Every figure below was measured by the make target named with it. Cycle counts are at
the clock of the design and come from the tests of `make test` unless another target is
named.

| Figure | Value | Measured by |
| --- | --- | --- |
| Throughput, test code, 10 iterations, back to back, Offload top with a 200-cycle memory (target 3,600) | 3,311.7 cycles per codeword over 10 frames; 3,319.2 over 20 frames (22-frame run, make measure) | make test (throughput_testcode_offload); make measure |
| Throughput, test code, 10 iterations, back to back, Offload top with a 500-cycle memory (target 3,600) | 3,301.1 cycles per codeword over 10 frames | make test (throughput_testcode_lat500_offload) |
| Throughput, test code, 10 iterations, back to back, Offload top with a 200-cycle memory, 4 of 12 jobs retransmissions that combine with their HARQ buffers (target 3,600) | 3,308.9 cycles per codeword over 10 frames | make test (throughput_testcode_harq_offload) |
| Throughput, test code, Inline top at the full stream rate (target 3,600) | 3,309.2 cycles per codeword over 10 frames; 3,313.6 over 20 frames (22-frame run, make measure) | make test (throughput_testcode_inline); make measure |
| Throughput, random-structure code with the test code's parameters, whose layers share columns one and two apart and wait on those hazards (no target) | 10,046.2 (Offload) and 10,054.8 (Inline) cycles per codeword, on the RTL before the staging change | make measure (throughput_random_offload, throughput_random_inline) |
| Throughput, test code, decoder core alone | 3,309.9 cycles per codeword over whole pairs of results | make test (dec_core_throughput) |
| Frame timeline at the check node array, test code (no target) | 6,580.5 cycles from first to last edge, 46.1 to the next first edge in the slot, 122.5 to the result in the core; 6,587.4, 45.8 and 593.7 to the completion at the Offload top (200-cycle memory); 6,578.9, 47.1 and 167.7 at the Inline top | make test (dec_core_throughput, throughput_testcode_offload, throughput_testcode_inline) |
| Layer latency, test code, B = 2.n_m (a planning budget of 128 cycles, no target) | 134.5 cycles on average, 156 at most, issue to last result | make test (dec_core_layer_latency) |
| Check node array idle at a code change, decoder core, both orders of GF(64) and GF(256) (target at most 64) | at most 20 cycles from the last edge of the frame that ended; 24 behind a long GF(256) frame; 0 at every change under the count of idle cycles with a slot empty | make test (dec_core_code_switch, dec_core_code_switch_long) |
| Check node array idle at a code change at the tops, on streams of at least four old-code frames with both slots busy (target at most 64 per change, Verification, Section 5.1) | 0 at each change and 0 in each control stream, at both tops: the test code to GF(256) N = 512 at n_m = 16 and back, n_m 16 to 32 and back (code_switch_field_*), another GF(64) polynomial, N = 682 with weight-4 columns, and back (code_switch_code_*); test-code frames at 3 iterations, the others at 2 | make test (code_switch_field_offload, code_switch_field_inline, code_switch_code_offload, code_switch_code_inline) |
| Check node array idle at a code change at the tops under the stricter count, every cycle with a decoding slot empty while a job whose input has been offered waits (limit 64 kept, known failures) | 0 at every change but the pinned waits: start-up staging of the second job 412 (Offload) and 395 (Inline) behind the GF(256) frame, 526 (Offload) and 389 (Inline) in the random sequences, 2,301 in the fragmented-pages case; 479 behind two 16-page frames that hold all 32 pages (Inline random) | make test (code_switch_behind_gf256_*, code_switch_random_*, code_switch_fragment_inline) |
| Frame behind free pages split into short runs: a 22-page frame after a 16-page frame ends with 23 pages free in runs of 16 and 7 (target at most 64 idle cycles) | 12 idle cycles in the decoder core, 0 at the Inline top, while the frame waits with a slot empty | make test (dec_core_fragment, code_switch_fragment_inline) |
| Wait of a 16-page frame behind the 27-page frame (design review R14) | 32,647 cycles to stage; the array idles 3,289 cycles between them | make test (dec_core_large_pair_wait) |
| The 27-page frame behind a 16-page and a 12-page frame that decode together (design review R23) | 50,592 cycles to stage, 236 idle cycles at the array with a slot empty once its input is in | make test (dec_core_large_pair_wait) |
| Ninth job behind a GF(256) frame at n_m = 32 running ten iterations and eight test-code frames (design review R20) | accepted at cycle 48,896, when the first output frees a frame identifier; between the last edge of the eighth job (cycle 13,561) and the first edge of the ninth (49,539) the GF(256) frame issues alone | make test (dec_core_eight_frames) |
| Edge-table stall, irregular weight-4 profile (design review R9) | 91 stalled requests of 35,168 with both frames on one copy, none on two copies | make test (dec_core_r9_one_copy, dec_core_r9_two_copies) |
| DMA reads in flight at the Offload top (requirement eight) | 8 at a 400-cycle memory latency and never more, against a memory model that accepts 16; at most 8 writes | make test (dma_reads_in_flight_offload) |
| Completion record write at a 200-cycle memory latency, up to four records in flight | 196.7 cycles from AW to B, 894.1 cycles per job | make test (dma_record_latency_offload) |
| FB unit row interval, degree 4, B = 2.n_m | n_m cycles | make test (fb_unit_interval) |
| FB unit row interval, degrees 5 to 12 (no target) | degree 12: 641.4 cycles per row at n_m = 32, B = 64; 356.6 at n_m = 16, B = 32 | make test (fb_unit_interval_long) |
| FB unit message store per lane, before and after slot addressing | before: 6,430 cells, 841 um2 + 11,236 um2 in 40 fakeregfile_128x64; after: 8,754 cells, 1,145 um2 + 4,682 um2 in 20 fakeregfile_64x64 (8 lanes: 320 macros and 89,886 um2 before, 160 macros and 37,453 um2 after) | make synth UNIT=spb_fb_store |
| Software abort while a job's output writes wait for their responses (four rounds, at the output AW and up to 300 cycles after it) | every round completes ABORTED with cause SW_ABORT after the held response, and the retransmission combines with the job's buffer | make test (abort_wb_data_offload) |
| Former staging, test code / GF(256) N = 512 n_m = 32 | 573 / 2,141 cycles, 544 / 2,112 back to back | make test (sym_former_staging) |
| Reconfiguration soak, random commits every 20 to 80 frames with bad-profile commits, codes of one to twelve message pages, Offload jobs on four rings with changing priorities (target 10,000 frames, none lost, duplicated or mismatched; at least half of the commits with a frame in flight) | 1,000 frames per build passed on the RTL before the decoder-core and job-path changes of this release: Offload 634,150 cycles, 21 commits (1 bad, 5 over a held job), 20 with frames in flight besides a held job, 6 of two to twelve pages; Inline 724,311 cycles, 22 commits (2 bad, 4 over a held job), all with frames in flight, 2 of two to five pages; every converged frame and encoder output satisfies H. On this release's RTL the short soaks of make test pass, and a 10,000-frame run was stopped without a failure at 8,000 frames (Offload) and 7,000 (Inline) | make soak (SOAK_FRAMES=1000; 10,000 by default, stopped) |
| First access after a reset that cut traffic (reads waiting for data, writes waiting for responses, a W beat offered, a burst or an output packet in mid-transfer, a random point) | pass on both builds: APB completes in the second cycle without wait states, the Inline header beat is taken in the second cycle and ends as BAD_PROFILE, Offload keeps RREADY and BREADY high and issues nothing before the next doorbell | make test (reset_cut_first_access_offload, reset_cut_first_access_inline) |
| Corner cases: commit over a frame in mid-iteration, maximum puncturing with erased symbols, HARQ saturation, step budget short of n_m | pass on both builds; 180 of 192 LLRs saturated after four transmissions; 340 of 2,979 (Inline) and 525 of 4,560 (Offload) check steps short of n_m | make test (corner_*) |
| Fixed-point model against float BP at FER 0.01 (target 0.4 dB) | 0.350 dB (95% interval 0.268 to 0.435) on a fresh seed family, BP 1.528 dB, model 1.878 dB Eb/N0; 0.347 dB (0.273 to 0.422) on the seeds the LLR scale was chosen on | make accuracy |
| Formal proofs (24 checks) | reference counts, validation, per-ring completion order and no completion record written to an index software has not released (rings of 4 to 4,096 entries), page ownership and job order of the page allocator with its page return (4 pages, 4 frames, complete k-induction, depth 4), sorter output (also over GF(256) with operand costs up to COST_MAX, so sums saturate, depth 3), Inline issue order and output packets: complete k-induction (depths 2 to 4); progress with stalls, aborts and error responses free, counted in cycles in which the environment offers what the unit waits on: a complete oldest completion record written within 26, also when CQ_TAIL is an index being rewritten (k-induction depth 2, full sizes, 16 reached), a packet ended within its data beats plus one (k-induction depth 3, up to 128 data beats, bound reached at 32), an Inline job issued within 53 with bursts and rate-recovery outputs of up to 16 beats (k-induction depth 2; 11 at two beats, 10 reached); encoder scans at least 5 cycles apart (depth 2). 542 s wall in the 2-core clean-clone run, one check at a time beside make test | make formal |
| Mutants (deliberate test bugs on copies) | 31 rows: 25 caught by their tests (M006, M014, M031 and M034 by the cycle watchdog), 6 proved equivalent (M025 with eqy; M010, M013, M017, M020 and M027 with SymbiYosys miters; the miters of M013, M020 and M027 start both copies from reset with free internal state, k-induction depths 8, 1 and 1, the miters of M010 and M017 from equal state, see Known Issues), none waived. M030, retired earlier as a line gone although its line had moved into spb_offload_stream.sv, was restored there by the relocate command and is caught; M023 and M026 were relocated after the completion-queue changes and are caught | .ci/run (mutants.py run, prove.py) |
| Line and branch coverage of rtl/ | 99.5% of line points (1,514 of 1,521) and 99.2% of branch points (2,273 of 2,292) after the listed exclusions; 161 of 162 cover points hit, the full VN order queue listed as a known miss | make coverage (8-core clean-clone run of .ci/run) |
| CI steps, clean clone | 1,144 s on 8 cores, 4,124 s on 2 cores before the slot register change (Testing) | .ci/run |

The decoder core and the tops decode the test code at the same rate. In every
throughput run a frame takes about 6,580 cycles from its first to its last edge at the
check node array, and the next frame in its decoding slot takes its first edge about 46
cycles later. The I/O path of the tops adds only latency (about 170 cycles from a
frame's last edge to its completion at the Inline top and 590 at the Offload top with a
200-cycle memory, against 122 in the core), so it does not change the rate. The earlier
core figure (3,030.6) was an average over nine intervals of results that leave in pairs
about 600 cycles apart; over whole pairs it is 3,306.6.

Both tops were synthesized block by block and timed linked in OpenSTA by `make synth`,
before placement, at the ASAP7 slow corner and 480 MHz (period 2,083 ps), with the
port delays, clock uncertainty, input driver and output load of syn/constraint.sdc at
the top's ports. The figures below were measured on this release's RTL. The figures in
parentheses come from the previous make synth run, on the RTL before the completion
queue, descriptor address, frame table, glue leaf and slot register changes.

| Top | Cells | Logic area (um2) | Macros | Macro area (um2) | Worst setup slack (ps) | Worst path |
| --- | --- | --- | --- | --- | --- | --- |
| spb_offload | 4,562,162 (4,580,281) | 623,727 (624,742) | 338 (338) | 247,632 (247,632) | +224.0 (+194.2) | APB read data through the registers and the profile manager (port to port) |
| spb_inline | 4,378,134 (4,397,588) | 598,670 (599,769) | 337 (337) | 261,268 (261,268) | +216.0 (+229.4) | APB read data through the registers and the profile manager (port to port) |

No path fails in either top. The next paths that cross blocks in spb_offload run from
the former through the job router into the I/O block (+325.2 ps), from the scheduler
through the FB unit, GF permutation and VN unit into the operand gather (+493.6 ps),
from the message memory into the scheduler (+499.2 ps) and from the decision blocks into
the scheduler (+591.8 ps). The lane blocks' own worst paths are +695.4 ps (FB unit with
its check engines) and over +1,090 ps for the others. Linking and timing took 134 s and
4.0 GB (spb_offload) and 108 s and 3.3 GB (spb_inline), and make synth took 1,097 s in
all, beside a layout. Earlier runs gave 4,684,981 and 4,507,341 cells and 498 and 497
macros before the FB store slot change, which took 160 macros and about 51,000 um2 of
macro area out of each top (40 fakeregfile_128x64 per lane became 20
fakeregfile_64x64).

Synthesis results of the units before placement, ASAP7 slow corner, 480 MHz, with 30% of
the period on every port. Each was measured by `make synth UNIT=<unit>`, and a layout by
`make pnr UNIT=<unit>` with setup and hold at the slow and fast corners.

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Layout |
| --- | --- | --- | --- | --- |
| spb_fb_unit (whole, 6 check engines) | 308,939 before the slot change, not re-run | 41,913 + 40 fakeregfile_128x64 before the slot change; the store now takes 20 fakeregfile_64x64 | +324 | not run |
| spb_fb_pick | 2,993 | 334 | +39 | routed before the slot change, 3,394 cells, 351 um2: setup +30 (slow) and +454 (fast), hold +8 (slow) and +46 (fast), 0 DRC |
| spb_fb_rows | 7,569 | 964 | +1,029 | not run |
| spb_fb_out | 17,178 | 2,368 | +240 | not run |
| spb_ecn | 45,412 | 6,175 | +942 | not run |
| spb_former_lane | 8,339 | 1,210 | +1,027 | routed: +636 setup, +21 hold, 0 DRC |
| spb_sym_former | 119,248 | 16,809 | +999 | not run |
| spb_gf_perm | 8,293 | 1,172 | +682 | routed on the RTL before the package GF multiply (9,872 cells, 1,319 um2: setup +332 (slow) and +740 (fast), hold +20 (slow) and +47 (fast), 0 DRC) |
| spb_vn_engine | 17,322 | 2,470 | +832 (register to register +1,267) | routed at 30% utilization and 0.50 placement density (syn/config.mk), 20,333 cells: setup +500 (slow) and +950 (fast), hold +57.7 (slow) and +15.3 (fast), 0 DRC, 0 unrouted nets; 6,901 s on a loaded machine, detailed routing 76 min and 7.5 GB, 7,021 violations after its first pass and none after the seventh |
| spb_vn_chain | 6,877 | 890 | +660 (register to register +1,640) | not run |
| spb_vn_merge | 7,367 | 1,026 | +446 (register to register +1,354) | not run |
| spb_vn_unit | 102,152 before the leaf modules, not re-run; glue with its sub-units as black boxes 27 cells, 2.6 um2 | 14,125 | +622 | not run |
| spb_decision | 18,527 | 2,759 | +1,117 (register to register +1,531) | routed with this release's constraint, 20,687 cells: setup +717 (slow) and +1,041 (fast), hold +47.4 (slow) and +14.8 (fast), 0 DRC, 0 unrouted nets; 2,757 s on two otherwise free cores, 6,141 violations after the first pass of detailed routing and none after the fifth |
| spb_decision_queue | 5,584 | 771 + 1,873 in macros (8 fakeregfile_64x64) | +812 (register to register +1,340) | not run |
| spb_dec_hold | 828 | 83 + 16 fakeregfile_128x64 | +556 | routed with this release's constraint, 3,176 cells, 208 um2 + 16 macros: setup +303 (slow) and +563 (fast), hold +73 (slow) and +3 (fast), 0 DRC |
| spb_layer_sched (whole, 8 frames) | 315,822 | 44,529 + 28 fakeregfile_128x64 | +23 (register to register +843) | not run |
| spb_layer_retire | 7,376 | 944 | +601 | not run |
| spb_layer_issue | 68,459 | 9,443 | +242 | not run |
| spb_layer_issue (LANE_DEPTH=2, SYN_REDUCED=1 make synth) | 30,722 | 4,268 | +254 (register to register +1,322) | not run |
| spb_edge_fetch | 21,919 | 3,068 | +910 | not run |
| spb_c2v_write | 27,540 | 3,640 | +404 | not run |
| spb_former_write | 1,545 | 2 fakeregfile_128x64 in macros | +410 | routed with this release's constraint, 3,238 cells, 292.5 um2 + 4 macros, 0 DRC: setup +57 (slow, port to port from chan_frame to mem_wr_addr) and +450 (fast), hold +80 (slow) and -2.0 (fast, at a macro write data input), so it fails timing_ok; earlier constraint: +86 and +501 setup, +84 and +21 hold |
| spb_dec_buf | 6,426 | 670 + 2,247 in macros (8 fakeregfile_128x64) | +1,053 | not run |
| spb_frame_table | 10,867 | 1,535 | +764 | not run |
| spb_page_alloc | 861 | 131 | +701 | not run |
| spb_msg_mem | 208,260, was 302,439 (block of make synth) | 25,861 + 89,376 in macros (32 fakeram7_256x256), was 37,184 + 88,060 | +629.9 (register to register +1,174.5) | not run |
| spb_profile_mgr | 94,109 before the leaf module, not re-run; glue with its sub-units as black boxes 276 cells, 35.8 um2 | 10,210 + 92,115 in macros | +201 | not run |
| spb_prof_ctl | 23,483 | 2,966 | -6,296 at the reset pins of its 2,540 reset flops, unbuffered in synthesis (register to register +1,249) | routed with this release's constraint, 26,294 cells, 3,195 um2: setup +12.4 (slow, port to port from rbus_req to rbus_rsp) and +397 (fast), hold +46.3 (slow) and +8.4 (fast), 0 DRC, 0 unrouted nets; 3,091 s beside make synth and netlist_top, detailed routing 39 min and 8.2 GB, 6,492 violations after its first pass and none after the fifth |
| spb_prof_etab | 60,674 | 5,637 + 89,376 in macros | +397 | not run |
| spb_prof_etab (COPIES=4, SYN_REDUCED=1 make synth) | 14,390 | 1,531 + 22,344 in macros (8 fakeram7_256x256) | +360 | not run |
| spb_prof_validate | 12,274 | 1,677 + 2,739 in macros | +742 | not run |
| spb_prof_scan | 7,933 | 1,101 + 1,685 in macros | +444 | not run |
| spb_regs | 1,006 | 146 | +560 | routed with this release's constraint, 1,331 cells, 171.5 um2: setup +353 (slow) and +588 (fast), hold +70 (slow) and +20 (fast), 0 DRC |
| spb_dma | 23,289 | 3,187 + 2,013 in macros | +501 | routed, 24,436 cells, 3,355 um2 + 8 macros: setup +391 (slow) and +698 (fast), hold +68 (slow) and +12 (fast), 0 DRC |
| spb_ring_fe | 32,993 (31,982 before the address stage and the rewrite count) | 4,342 | +303 at data pins, register to register +809 (-1,137 at the unbuffered reset pins) | not run |
| spb_former_collect | 12,280 | 1,480 | +240 (register to register +1,275) | not run |
| spb_lane_links | 991 | 97 | +556 (register to register +1,757) | not run |
| spb_fb_writeback | 3,923 | 566 | +351 (register to register +1,557) | not run |
| spb_slot_control | 1,450 | 147 | +464 (register to register +1,772) | not run |
| spb_ecn_turn | 1,123 | 102 | +701 (register to register +1,742) | not run |
| spb_burst_fe | 6,259 | 935 + 1,445 in macros | +542 | not run |
| spb_encoder | 100,524 | 13,420 + 7,885 in macros | +842 | not run |
| spb_enc_info | 4,437 | 592 | +1,080 | not run |
| spb_enc_out | 25,938 | 3,560 | +778 | not run |
| spb_enc_pack | 1,439 | 233 | +1,214 | routed with this release's constraint, 1,535 cells, 243.2 um2: setup +942 (slow) and +1,188 (fast), hold +58 (slow) and +16 (fast), 0 DRC |
| spb_enc_scan | 10,465 | 1,459 + 1 macro | +710 | not run |
| spb_enc_solve | 32,334 | 4,218 + 4 macros | +730 | placed, clock tree and global route done in 2 h 5 min; stopped at pin access of detailed routing after 2 h 18 min |
| spb_gf_tables | 20,948 | 3,082 | +672 | not run |
| spb_job_router | 21,702 | 3,386 | +555 (port to port, core abort to decoder abort) | not run |
| spb_fb_store | 8,754 | 1,145 + 4,682 in macros (20 fakeregfile_64x64) | +589 | not run |
| spb_former_front | 17,459 | 2,502 | +634 | not run |
| spb_ecn_sorter | 22,903 | 3,151 | +967 | not run |
| spb_harq_ctl | 2,262 | 318 | +388 | not run |
| spb_harq_mem | 11,506 | 1,424 + 8 macros | +373 | not run |
| spb_offload_seq | 10,176 | 1,396 | +502 | not run |
| spb_inline_seq | 3,854 | 526 | +502 | not run |
| spb_layer_admit | 156 (was 211 with 896 pins) | 18.9 | +746 (22 pins) | routed with this release's constraint, 174 cells, 19.6 um2: setup +595 (slow) and +699 (fast), hold +80 (slow) and +27 (fast), 0 DRC |
| spb_syndrome | 1,044 | 138 | +640 | routed with this release's constraint, 931 cells, 124.2 um2: setup +501 (slow) and +656 (fast), hold +67 (slow) and +27 (fast), 0 DRC |
| spb_core_ram_fifo (8 bits, depth 8; in the tops as spb_decision_queue) | 591 | 83 | +1,147 | routed, 610 cells, 84 um2: setup +1,088 (slow) and +1,297 (fast), hold +102 (slow) and +49 (fast), 0 DRC |
| spb_core_fifo | 217 | 31 | +1,182 | not run |
| spb_core_fork | 14 | 1.8 | +772 | routed with this release's constraint, 25 cells, 2.6 um2: setup +644 (slow) and +717 (fast), hold +70 (slow) and +21 (fast), 0 DRC |
| spb_rst_sync | 5 | 0.9 | +1,356 | not run |

The unit rows of spb_layer_sched, spb_c2v_write, spb_frame_table, spb_page_alloc and
spb_msg_mem were synthesized from this release's RTL (the per-frame page table), the
encoder and the other sub-units without an earlier figure on the RTL before it, which
they do not contain, and the others before the page table and earlier changes that
reach them only through package widths. The layouts of spb_regs, spb_syndrome,
spb_enc_pack, spb_former_write, spb_core_fork, spb_layer_admit and spb_dec_hold ran on
this release's RTL with this release's constraint (clock uncertainty, input drive and
output load), those of spb_dma and spb_core_ram_fifo with this release's port reference
but before the uncertainty, drive and load, and those of spb_former_lane, spb_gf_perm
and spb_fb_pick with the earlier constraint (port delays from the ideal clock edge),
spb_gf_perm and spb_fb_pick also before the package change to eight frames.

`make xcheck` starts every flop and every input that is not held (dv/netlist/units.txt)
at X in Icarus, with the platform's ASAP7 cell models, and checks that every listed
control output is known after reset. On the RTL before the FB store slot change and the
abort marks, 13 units pass from their own synthesis (spb_regs, spb_dma, spb_rst_sync,
spb_core_fork, spb_core_ram_fifo, spb_harq_ctl, spb_output, spb_rate_rec, spb_burst_fe,
spb_harq_mem, spb_offload_cpl, spb_ring_cq, spb_ring_fe). On this release's RTL, 13
pass from the block netlists of make synth (spb_regs, spb_inline_io, spb_offload_io, spb_encoder,
spb_sym_former, spb_vn_unit, spb_decision, spb_fb_unit, spb_gf_perm, spb_syndrome,
spb_operand_gather, spb_output, spb_msg_mem). spb_job_router, spb_profile_mgr (and
spb_ctrl) and spb_layer_sched failed there, because a ready followed the request fields
while no request was made. Each ready now ignores the fields while its valid is low, and
on the RTL of that fix the four pass from their own synthesis (22,525, 93,286, 94,876
and 316,546 cells; spb_layer_sched before the frame-table refactor of this release was
merged beside it), as do the leaf units of the glue and the frame table
with its page return (spb_former_collect 12,280, spb_lane_links 991, spb_fb_writeback
3,923, spb_slot_control 1,450, spb_ecn_turn 1,123, spb_frame_table 11,936 cells). With
the slot register change, spb_profile_mgr (93,333 cells) and spb_ctrl (94,364) pass from
their own synthesis, and both tops pass from the block netlists of this release's make
synth, with the glue and single blocks started from X and the lane blocks as stand-ins,
each checked alone first (Verification, Section 7.2).

| Check (make xcheck, Icarus) | Cells | Compile | Run |
| --- | --- | --- | --- |
| spb_inline, lanes as stand-ins | 748,758 | 73 s, 7.2 GB | 49 s, 2.5 GB |
| spb_offload, lanes as stand-ins | 932,786 | 92 s, 8.9 GB | 62 s, 3.2 GB |
| spb_layer_sched (block, 4 sub-blocks, before the ready fix) | 319,613 | 47 s, 2.7 GB | 53 s (failed: c2v_ready, fdone_ready) |
| spb_fb_unit (block, with check engines) | 315,287 | 65 s, 2.7 GB | 65 s |
| spb_msg_mem (block) | 209,227 | 27 s, 2.0 GB | 27 s |

`make netlist_top` built the Inline top in Verilator from its 17 block netlists
(4,378,134 cells) of this release's make synth. Its 11 block libraries and the final
build took 1,825 s added up, 834 s of wall-clock time with four builds at a time (1,942 s
of CPU time, peak 4.0 GB), and e2e_small64_inline (seed 1) passed in 49 s. The Offload
top (19 netlists, 4,562,162 cells) reused the 9 libraries it shares with Inline and built
4 more, 339 s added up and 277 s of wall-clock time (441 s of CPU time), and
e2e_small64_offload passed in 56 s. In both tests 10 jobs converged, every one equal to
the model, and the H check passed.

## Implementation

Implementation uses the OpenROAD flow with ASAP7 from one configuration (syn/config.mk)
and one constraint file (syn/constraint.sdc). The clock is 480 MHz, with 50 ps of setup and
20 ps of hold uncertainty. Inputs are driven by the platform's synthesis driver cell
(BUFx2_ASAP7_75t_R) and outputs carry its synthesis load of 3.898 fF. Every port except the
clock has a maximum delay of 30% of the period and a minimum delay of zero, inputs and
outputs alike. An output promises only that its data holds until the clock edge, and an
input assumes no more, so hold between two units is covered by each unit's own port
checks and the 20 ps hold uncertainty, which stands for the clock tree between them.
Setup between units is checked only by the linked timing of `make synth`, before
placement. Hold is repaired to a margin of 15 ps (HOLD_SLACK_MARGIN), because the routed
parasitics took up to 2 ps back from the repair on short paths into macro data pins.
Port delays are counted from the clock arrival at one of the unit's own
flops, so after clock tree synthesis they include the unit's insertion delay at each
corner, as the flops that drive and receive the ports on a chip sit on the same clock
tree. A unit without a flop has no such reference, so the constraint file stops with an
error rather than count its ports from the ideal edge. There are no other timing
exceptions. The flow runs in a folder outside the repository, named by `SYN_WORK`. It
stamps syn/config.mk, syn/constraint.sdc, the unit's parameters and its file list, and
deletes the unit's earlier results, logs, objects and reports when the stamp changes. For synthesis, `spb_ram` maps every array over 4,096
bits to ASAP7 fakeram macros and `spb_ram_1r1w` to fakeregfile macros when
`SPB_SYNTH_MACROS` is defined. The check engine keeps its own hierarchy in synthesis
(keep_hierarchy).

`make synth` synthesizes both tops block by block (syn/blocks.txt, syn/hier.py): every
block is synthesized once per parameter set with the blocks inside it as black boxes,
the remaining top-level logic (glue) likewise, and OpenSTA links the netlists of each top
and times it at the slow corner with the constraint file at the top's ports. The lane
blocks (operand gather, VN unit, GF permutation, decision, syndrome, FB unit) enter the
link as OpenSTA timing models, because eight copies of their netlists would need about
13 GB in OpenSTA; their own register-to-register paths are timed on their netlists. The
timing models and the lane blocks' own figures are made under the same constraint file,
with its 50 ps of setup uncertainty.
A block netlist newer than its sources is reused. `make synth UNIT=<module>` synthesizes
one unit.

The unit summaries take the cell and macro counts and areas, the port count, the worst
setup and hold slack over both corners and the router's violation count from the flow's
own metrics. syn/report.tcl adds only the worst path of each check and corner with its
start and end point, the register-to-register path and the macro kinds, and before
placement it times data pins only. make synth takes the cell, macro and block counts and
the area of every block from the flow's synthesis statistics and the macro areas from
OpenSTA, and drops the parameter lists on the block instances of the netlists, which
OpenSTA does not read. The flow's own hierarchical synthesis runs a whole top in one
Yosys process, and its block flow starts from finished block layouts, so the tops are
still synthesized block by block. The link step of the shortened syn/hier.py, run on
copies of this release's block netlists, gave the same summaries and timing reports as
make synth (600 s of CPU time and 4.0 GB at most for both tops).

`make pnr UNIT=<module>` takes one unit to routing and checks setup and hold at the slow
and fast corners, unrouted nets and router DRC. Synthesis and each report stop after
2,400 s (SYN_TIMEOUT), and the layout stops after 10,800 s (PNR_TIMEOUT). `make pnr`
without a unit lays out every whole and reduced unit of syn/units.txt three at a time
(PNR_JOBS), on two cores each, largest first by the cell count on its line. A unit is
started only while the memory shares of the running units stay within 24 GB
(PNR_MEMORY_GB), each share scaled from 22 GB at 60,000 cells (at least 2 GB), because detailed routing
peaked at 6.9 GB for spb_decision (18,527 cells) and 10.5 GB for spb_enc_solve (32,334). A unit past 40,000 cells
is laid out through its listed sub-units or at the reduced parameters named there.
spb_ecn is laid out through spb_ecn_sorter and spb_ecn_turn. spb_msg_mem is laid out
with one read and one write port and short queues, because two of each give 61,301 cells
(two reads and one write 51,120, one read and two writes 44,637; SYN_REDUCED=1 make synth
UNIT=spb_msg_mem), spb_prof_etab with four of its sixteen edge-table copies (COPIES=4), and
spb_layer_issue with two-entry lane queues (LANE_DEPTH=2). `SYN_REDUCED=1 make synth
UNIT=<module>` synthesizes a reduced unit at the parameters of its line. Where the pins
of a unit need more die edge than 40% utilization gives, the configuration makes its die
a square sized from the pin count. Every unit is laid out at the parameters of its
instance in the tops, which are also its defaults. With `PNR_REUSE=1`, make pnr keeps the
finished layout of a unit whose netlist (without its source line attributes) and stamp
are those it was laid out from, so the list can be laid out over several runs; otherwise
every layout step runs again.

The logic of a split unit outside its listed sub-units (glue) is not laid out, so the
glue of five split units was moved into leaf units of its own: spb_former_collect
(12,280 cells) in the symbol former, spb_lane_links (991 per lane) in the decoder core,
spb_fb_writeback (3,923) in the FB unit, spb_slot_control (1,450 per slot) in the layer
scheduler and spb_ecn_turn (1,123) in the check engine (make synth UNIT=<leaf>). Each
parent was proved equal to its earlier version with Yosys (equiv_make, equiv_simple and
equiv_induct over the flattened parent with its listed sub-units as black boxes, every
cell proven), and a planted change in a copy failed the check. The glue that remains was
measured by synthesizing each parent with the settings of make synth and its listed
sub-units as black boxes. The totals come from the block netlists of the previous make
synth, before the leaf units (spb_ctrl, spb_dec_core and spb_cn_array, which have no
block netlist, as the sum of their parts). The table below gives the glue of every split
unit.

| Parent | Cells outside the listed sub-units | Cells in all (previous make synth) |
| --- | --- | --- |
| spb_offload | 0 | 4,580,281 |
| spb_inline | 2 | 4,397,588 |
| spb_ctrl | 66 | 94,973 (Offload), 94,925 (Inline) |
| spb_profile_mgr | 276 | 93,901 |
| spb_offload_io | 24 | 85,878 |
| spb_encoder | 894 (job record, state machine and GF-table build control) | 101,253 |
| spb_dec_core | 2 (was 7,206) | 4,275,862 |
| spb_cn_array | 0 | 2,522,296 |
| spb_fb_unit | 0 (was 3,951) | 315,287 |
| spb_sym_former | 0 (was 11,750) | 119,392 |
| spb_vn_unit | 27 | 95,629 |
| spb_ecn | 0 (was 1,122) | 46,054 |
| spb_layer_sched | 44 (was 3,120) | 319,613 |

## Known Issues

The items below are open. Tests that fail are listed in dv/tests/known_failures.txt
with their failure messages and do not fail `make test`.

| Item | Reason |
| --- | --- |
| The second job stages behind the first | One former stages one frame at a time, and the block takes the second job's whole input ahead of the former (the burst buffer in Inline, the LLR read buffer in Offload). The second job's staging (573 cycles for the test code) therefore runs after the first frame has taken its slot, while slot 1 is empty and the first frame issues alone. The five code-change tests that keep the stricter count of every idle cycle with a slot empty count these cycles at the change to the second job: 395 in code_switch_behind_gf256_inline, 412 in code_switch_behind_gf256_offload, 526 in code_switch_random_offload, 389 in code_switch_random_inline and 2,301 in code_switch_fragment_inline (limit 64). The Verification document (Section 5.1) reports this start-up staging as a figure beside the change, not as its cost, and the code_switch_field and code_switch_code tests, which follow that rule, count 0 at every change. Each of the five tests holds its listed wait to a pinned ceiling (its figure plus 3 to 4%) and checks every other change against 64. The decoder core, fed at the former's rate, counts 29 for the same change (dec_core_code_switch_long). Staging both frames side by side, or reading the input later, would only start the count later, and the array would take its edges no sooner (Design Review R29); a trial that read the last LLRs of each Offload input late passed the count (26) while the first frame's first edge came 203 cycles later. A second former with its own input stream was not designed. This is the second attempt at the stricter count, and the five tests are known failures. |
| A next frame whose channel pages do not fit beside a pair that fits | When two decoding frames leave fewer free pages than the next frame's channel group, the next frame stages only after one of them ends, although it fits beside the other (Design Review R25). code_switch_random_inline shows it behind two 16-page frames: 479 idle cycles for a 3-page frame, a known failure with a pinned ceiling of 495. In code_switch_code_* a stream of N = 682 frames with weight-4 columns at n_m = 16 makes the fourth frame wait 362 (Inline) and 116 (Offload) cycles with a slot empty, behind two frames and a staged channel group that hold 31 of the 32 pages; the wait falls ahead of the change and is reported beside it. |
| The former's staging rate bounds code changes after short frames | A change from the test code to GF(256) N = 512 counts 0 when the test-code frames run 3 or more iterations (code_switch_field_*), but 500 idle cycles at the Inline top when they run 2 (a run of code_switch_field_inline with --iters 2, not in make test): the GF(256) frame's staging takes longer than the two test-code frames ahead of it decode, so it takes its slot late. How close the 3-iteration streams come to a miss was not measured. |
| The next job waits for a frame identifier | Eight frames behind a slow GF(256) frame use every identifier, so the ninth job is accepted only when the first output leaves, while the GF(256) frame issues alone (Design Review R20). In dec_core_eight_frames the ninth job is accepted at cycle 48,896 and the slow frame issues alone from cycle 13,561 to 49,539. The decoder core testbench sends a job's LLRs only after the core accepts the job, so its count of idle cycles with a slot empty does not show this wait. No top-level test runs this case. |
| A frame in a slot before it is mapped counts as holding the slot | A staged frame takes a free or sealed slot before its C2V pages are mapped, so the code-change count stops at slot entry even though its first layer waits for pages. For pairs of at most 32 pages the wait is the 13 cycles of the allocator; above 32 pages it lasts until the other frame ends (dec_core_large_pair_wait: a 12-page frame waits in its slot beside the 27-page frame while the array idles 36,429 cycles, 78 of them counted). |
| Frame pairs above 32 pages cannot overlap | Design review R14; the second frame stages once its channel pages are free and issues only after the first frame has returned its pages (dec_core_large_pair_wait: a 16-page frame behind the 27-page frame waits 32,647 cycles to stage). |
| spb_layer_sched has 23 ps of margin at its own ports | The worst path of the unit alone runs port to port from the frame input through the frame select and channel-base add of spb_former_write to the former's write address (register to register +843 ps). It does not exist in the linked tops. A register on that port would remove it. |
| C2V write queue | Each lane's C2V write passes a two-entry queue in spb_c2v_write, which removed the port-to-port path of spb_layer_sched and costs about 18,700 cells (spb_c2v_write 27,540, was 8,825) and one cycle of write latency. The test-code throughput went from 3,301 to 3,341 cycles per codeword with the page table and the queue; the share of each was not measured. |
| Message memory of 2.1 Mbit against about 1.3 Mbit in the requirements | One frame of the largest profile needs 1.75 Mbit (Microarchitecture, Section 4). |
| Page table in registers | The table of 8 frames by 32 pages (1,280 bits) is read by all 17 message-memory requesters in the same cycle, so it stays in registers. The lanes select their page from four rows (the frame and the sealed frame of each slot), the former from the whole table. spb_page_use_checker reaches the message memory and the allocator through hierarchical references from its binding on spb_dec_core, and the message-memory unit test never rewrites the table under traffic (the decoder-core and top tests do). |
| Message memory before-figures not re-measured | The synthesis of the earlier spb_msg_mem was not repeated with this release's flow, so its 302,439 cells and 88,060 um2 of macros come from the earlier make synth run. |
| Column weights kept as a per-slot copy | An edge-table entry uses all 32 bits (link, layer and row ends, coefficient, column); carrying the 2-bit weight code needs 16 more bits per edge-table word. |
| Profile manager edge-table selects and copy headers in flops | spb_prof_etab (60,674 of the profile manager's 94,109 cells) keeps five 256-bit 16:1 read selects, because merging the validation and EDGE_DATA channels would lengthen EDGE_DATA wait states past the specified four cycles. The 16 copy headers answer register reads without wait states. Validation takes 800 to 1,400 cycles longer than before its per-column RAM. |
| FB unit store above n_m = 16 | A V message above n_m = 16 is written and read over two cycles, and an input waits while an F or B result that shares its banks is written. Degrees 2 to 4 still enter every n_m cycles (fb_unit_interval). |
| HARQ streams on one process are serialized | In Offload a HARQ stream starts while the write response of the one before it is owed, unless both name one HARQ process; a job on a held process stops the job queue until the release. Output writes and up to four completion records are in flight at once. The decoder core sets the pace, so the test-code figures at the Offload top are within a few cycles per codeword of the Inline top and the decoder core at 200 and 500 cycles of memory latency. |
| Weight-4 columns lose about 0.7 dB against BP | Algorithm, Section 10: the max-log arithmetic has no correction of the listed costs, and the offset cannot recover it (a float min-sum decoder shows the same loss). |
| Accuracy intervals reach past 0.4 dB | With 5,000 frames per point the 95% interval of the gap is 0.268 to 0.435 dB; more frames would resolve it. |
| Information rate at 480 MHz rests on synthesis before placement | The test code carries 768 information bits per codeword, so 3,319.2 cycles per codeword at the Offload top over 20 frames (make measure, throughput_testcode_offload) gives 111.1 Mbit/s at 480 MHz. The tops meet 480 MHz in synthesis before placement only. |
| Rows above degree 4 take longer than n_m cycles | Six check engines cannot take a degree-12 row every n_m cycles: 641.4 cycles per row at n_m = 32 (fb_unit_interval_long). No target applies to them. |
| Soak of 10,000 frames on this release's RTL not completed | make soak (COVERAGE=0) ran on this release's RTL beside other work and was stopped before its end: the Offload run had completed 8,000 frames (7,027,484 cycles) and the Inline run 7,000 (6,492,555 cycles), each without a lost, duplicated or mismatched frame and without a checker or watchdog failure, after about 2 hours and 55 minutes of the long runs. Because the run did not end, its count of commits with a frame in flight was not evaluated. At about 20 minutes per 1,000 frames on one core, 10,000 frames take about 3.5 hours per build, so SOAK_TIMEOUT is 21,600 s. Earlier, 1,000 frames per build passed with the multi-page codes and four rings on the RTL before the decoder-core and job-path changes of this release. In that Inline run no commit under traffic had six or more pages. |
| Descriptor fetch takes one more cycle | spb_ring_fe computes a descriptor's address in a cycle of its own after the ring pick, which moved its worst data-pin path before placement from +122 to +303 ps (make synth UNIT=spb_ring_fe, 32,993 cells; the figure leaves out the reset pins, as in the row below). Each descriptor fetch takes one cycle more; the test-code throughput figures of make test are unchanged with it (3,311.7, 3,301.1 and 3,308.9 cycles per codeword at the Offload top). |
| Converged frames checked against H through the model's codeword | A decode returns only its information bits, so the H check takes the model's codeword after the design's output matched it bit for bit; the design's parity decisions are not visible at the ports. |
| Layout of most units not run | make pnr over the whole of syn/units.txt has not run. On this release's RTL with its constraint (clock uncertainty, input drive and output load), spb_regs, spb_syndrome, spb_enc_pack, spb_core_fork, spb_layer_admit (narrow port) and spb_dec_hold routed with no DRC and no negative setup or hold at either corner (make pnr UNIT=<unit>), and so did spb_vn_engine at a lower density, spb_regs again with the zero input minimum delay and the 15 ps hold margin, and spb_prof_ctl with the slot register change. spb_former_write, which missed fast-corner hold by 2.0 ps before the hold margin, was not laid out again. spb_enc_solve reached detailed routing in 85 minutes on a loaded machine (macro placement 9 minutes, global placement 9, clock tree 6, pin access within the global-route step 21) and was then stopped by the kernel's out-of-memory handler at 10.5 GB, with 1,541 violations halfway through its first pass; spb_decision was stopped the same way at 6.9 GB in its second pass, because three layouts shared 24 GB with simulation builds, and then routed clean at the common density when run again alone. None of spb_ecn_sorter, spb_prof_etab (COPIES=4), spb_layer_issue (LANE_DEPTH=2), spb_fb_out, spb_harq_ctl, spb_ring_fe or the reduced spb_msg_mem has been laid out on this RTL. The glue of a split unit is not laid out: spb_encoder keeps 894 cells outside its sub-units, spb_profile_mgr 276, spb_layer_sched 44 and the others 66 or fewer (Implementation). |
| Synthesis timing counts unbuffered reset pins | The synthesis report of a unit times the asynchronous set and reset pins while the reset net is still unbuffered, so a unit with many reset flops fails timing_ok at synthesis (spb_prof_ctl: -6,296 ps over 2,540 reset flops, register to register +1,249; spb_ring_fe: -1,137 ps at the set pin of a fetch state flop, register to register +809). The layout buffers the reset. |
| Ring stop bounds at the AXI ports not measured | The Interface Specification (Sections 3.3 and 4.4) bounds in cycles at the AXI ports the descriptor-fetch AR and the last record AW that can follow the write clearing a ring's ENABLE (four and seven cycles), and the last record AW whose response is dropped after a completion-write error (seven cycles). These bounds were derived by reading the ring front end, completion queue and DMA RTL, and no test measures them. |
| Thin hold margins and the port reference | Before the 15 ps hold margin of syn/config.mk, fast-corner hold on macro inputs was +12 ps (spb_dma), +3.1 ps (spb_dec_hold) and -2.0 ps (spb_former_write, which failed), because the flow repaired hold only to zero. With the margin, spb_regs routed with +9.7 to +11.0 ps at the fast corner (make pnr UNIT=spb_regs, two runs) and spb_prof_ctl with +8.4 ps (make pnr UNIT=spb_prof_ctl, at an input port into a flop), so the routed parasitics still take part of the margin back; the three units above were not laid out again. Port delays are counted from one flop's clock pin, so skew inside a unit (up to 108 ps in spb_dma at the slow corner) moves the port hold check by up to that amount either way. |
| Full-top timing before placement, lane blocks as models | make synth times the linked tops at the slow corner with an ideal clock, no wire load and no hold check. The lane blocks enter the link as timing models, 24 ps pessimistic in the one comparison made (spb_layer_sched with its gathers). |
| Netlist simulation of the tops | make netlist_top runs one short test per top (e2e_small64_inline, e2e_small64_offload) without checkers or their DPI monitors, so the code_switch_*, corner_* and soak_* tests cannot run on it. Whether the block libraries start from the harness's random state was not checked. The whole tops were not started from X, because Icarus would need about 42 GB (Inline) and 44 GB (Offload), estimated from the memory per cell of the top checks and not measured. make xcheck starts each top's glue and single blocks from X, with the lane blocks as stand-ins checked alone. The held inputs of make xcheck (valids, readies, strobes and register levels, which the Interface Specification requires to be known) stay at zero, and every other input is driven from X. The control and held port lists of dv/netlist/units.txt are written by hand. |
| Read data of the RAM wrappers is not held with macros (ram_macros_hold) | The wrappers promise read data only in the cycle after the read (Microarchitecture, Section 4); the register arrays hold it, the macro models do not. Every top-level test runs on the macro models and passes. The testbench counts hold errors and read errors apart, and only the hold messages are listed, so a wrong read in the cycle after a read fails the run. |
| VN order queue never fills | The queue has 16 entries, but at most 9 are held in the tests (four engines with two edges each and the bypass register). The cover point stays in the list as a known miss; unreachability is argued, not proved. |
| Mutant miters M010 and M017 start from equal state | Unlike the miters of M013, M020 and M027, the miters of M010 (spb_vn_engine) and M017 (spb_rate_rec) assume in their first cycle that both copies hold the same state, registers outside the reset included, and start them from reset from there. A difference at power-up in a register that the reset does not clear is therefore outside these two proofs. |
| Mutant proof M020 keeps assumptions on its surroundings | The miters start from reset without assumptions on internal state. M020 still assumes edge-table and GF-table response timing and table contents, which the encoder checker asserts in simulation; M013 assumes rows of at least two edges, which validation enforces. |
| Formal bounds at small settings | The progress bounds count only cycles in which the environment offers what the unit waits on, so they bound a unit's own delay, not how long its neighbours stall. The Inline issue bound is a complete k-induction proof at JOB_DEPTH = 2 with bursts and rate-recovery outputs of at most 16 beats, where it is 53 counted cycles. The induction slows as bursts grow (32 beats took about 119 s, 64 beats did not finish in 300 s), so bursts of full length are not proved, and its checker keeps the issue bound for windows with every port ready. Its rate-recovery and burst-buffer rules are written from the ports. The output packet bound is proved for every bit count of the result port. The completion-ring proofs take rings of 4 to 4,096 completion entries, with CQ_BASE and CQ_SIZE written only while the ring is stopped, so a ring of 2 entries is left to simulation (probe_ring_sizes_offload). The sorter saturation proof runs at n_m = 8 over GF(256). |
| CI time on 2 cores measured beside other work | The 2-core run of .ci/run (4,124 s, Testing) ran on two pinned cores while the other six ran another CI run and a layout, so it shared memory bandwidth; it has not been repeated on a machine of two cores. The top-level tests run at a few hundred cycles per second, and about half of the simulator time goes to the check engines of the eight FB units, which are evaluated in every cycle. |
| Verible layout | Verible aligns each comment-separated group of a port list on its own and cannot express continuation lines that start with the operator or aligned typedef names, so the RTL follows Verible's layout. |
| Repeated port lists | The duplicate finder pairs the two tops' signal declarations, the I/O blocks' port lists, testbench instance connections, the thin per-macro simulation wrappers, the environment of the two completion-queue proofs, the read and write round-robin picks of spb_dma, the port list of spb_offload_seq with that of spb_offload_stream, the port list of spb_profile_mgr with that of spb_prof_ctl, which each passes through, and the set-up lines of the probe tests. |
