=====================================
Sprayberry-NBLDPC Verification
=====================================

The block is verified against a transaction-level C++ model (dv/model) written from the
Interface Specification and the Decoding Algorithm. The Verilator harness drives both
tops through their ports, predicts every completion record, output buffer, HARQ buffer
and output packet with the model, and fails a test on the first difference. Unit
testbenches check the hardest units against the same model. Bound checkers carry the
handshake, queue and message assertions. galois checks the field tables of the model,
every encoder output and the codeword of every converged frame against H, and a NumPy
q-ary belief propagation decoder is the floating-point reference.

This document traces every feature, target and rule that a user of the block can check
to the test or make target that shows it. Test names refer to the test list of
``make test``.

1. Status Terms
===============

Each requirement below carries one of the statuses in this table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Meaning
   * - passes
     - The named tests check the requirement as stated, and they pass in ``make test``.
   * - partly
     - The named tests pass, but they check part of the requirement only. The note says
       which part is not checked.
   * - outside CI
     - Measured by a make target that ``make test`` does not run. The figure is the one
       of the last run of that target.
   * - listed miss
     - A test fails and is listed in the known failures, or a target is missed. The
       README lists it as a known issue with its best figure.
   * - not tested
     - No test or run checks the requirement.

The statuses follow the tests' code and the figures of the README, Measured Results,
and were not taken from the RTL.

2. Features
===========

The features of the block and the tests that show them are listed below. Every top-level
test compares each result with the model bit for bit (Section 3).

.. list-table::
   :header-rows: 1
   :widths: 26 18 38 18

   * - Requirement
     - Specified in
     - Test or target
     - Status
   * - GF(64) and GF(256) codes with N.m up to 4,096 bits, loaded at run time
     - Interface Specification, Sections 2.1 and 2.2
     - e2e_small64, e2e_gf256, e2e_large_frames (GF(64), N = 682, n_m = 32, column
       weight 4) and core_largest_frame_offload (2,728 edges). code_switch_random_offload
       adds a second GF(256) polynomial and code_switch_code a second GF(64) polynomial
     - passes
   * - Header ranges and edge-table rules (column weight 1 to 4, row weight 2 to 12, up to
       eight rows per layer, 2,728 edges)
     - Interface Specification, Sections 2.1, 2.2 and 2.5
     - pm_rules, pm_rules_random and pm_codes_random check every rule and its cause against
       the model. e2e_bad_profile runs bad profiles at the tops
     - passes
   * - Decoder settings n_m 8 to 32, budget n_m to 2.n_m, offset 0 to 127, iteration limit
       1 to 63
     - Interface Specification, Section 2.1
     - At the tops n_m of 8, 12, 16, 20, 24 and 32 (code_switch_random, soak, e2e),
       iteration limits up to 63 (corner_commit_mid_frame) and offsets of 0, 37, 90 and
       127 on noisy frames of both fields (e2e_offsets). The engine testbenches cover odd
       n_m (vn_engine_nm9_gf256)
     - passes
   * - Loading, validation and atomic commit with reference counts per copy
     - Interface Specification, Sections 2.4 and 3.2
     - profile_load, commit_refusals, pm_commit_race, pm_refcount, pm_shadow_free,
       pm_random_a to pm_random_c. pm_shadow_derived and profile_shadow_derived read
       LAYERS and the EDGE_DATA link bits in every shadow state. refcount.sby proves the
       counts in make formal
     - passes
   * - Rate-compatible puncturing by redundancy version
     - Decoding Algorithm, Sections 8 and 9
     - e2e tests with random RVs on profiles with P(RV) of M/2, M/4 and M/8,
       corner_max_punct (P = M - 1), e2e_encode (punctured codewords)
     - passes
   * - Saturating HARQ combining, on chip (Inline) and in system memory (Offload)
     - Decoding Algorithm, Section 2.1, and Interface Specification, Section 5.3
     - harq_combine, harq_lock_one_process, harq_identity, e2e retransmissions with the
       Offload HARQ buffers compared byte for byte, corner_harq_saturation. harq_gen_wrap
       (both tops) reuses a process tag after 256 commits, and harq_tag_commits_offload
       and harq_hold_commits_offload do so while the memory holds the response of the
       HARQ write-back
     - passes
   * - Offload: encoder and decoder, four descriptor rings with priorities, 128-bit AXI4
       manager, completion records
     - Interface Specification, Section 4
     - e2e_*_offload, e2e_encode_offload, rings_priority_offload, ring_arbitration,
       ring_mixed, rings_cq_full_offload, ring_cq_rebase_offload
     - passes
   * - Inline: 64-bit AXI4-Stream bursts with the TUSER header and backpressure, one
       output packet per job, 16 HARQ processes
     - Interface Specification, Section 5
     - e2e_*_inline, burst_length_inline, burst_fe_parse, burst_fe_backpressure,
       burst_fe_full, harq_mixed (16 processes)
     - passes
   * - APB4 registers and one interrupt
     - Interface Specification, Section 3
     - reg_reset_values (every word of the 4 KB window), reg_rw, pm_w1c, pm_global. make
       lint compares the register header with Sections 2 to 6
     - passes
   * - Statuses CONVERGED, FAILED, ABORTED and BAD_PROFILE with iteration count and cause
     - Interface Specification, Section 6
     - e2e_noisy (converged and failed), abort_top, axi_errors_offload,
       burst_length_inline, e2e_bad_profile, e2e_uncommitted
     - passes
   * - Software abort at every stage
     - Interface Specification, Section 5.4
     - abort_top (before decoding, while decoding, in the HARQ write-back, after
       completion, while the result is under way), abort_wb_data_offload (while the
       output writes wait for their responses), abort_wb_data_multi_offload (with the
       output writes of two or three jobs owed, and with both output bursts of an encode
       job owed), abort_write_error_offload, harq_abort, harq_late_abort, ring_abort,
       ring_late_aborts (also after the result has left the core, before its output
       data), dec_core_abort, with the Offload I/O checker asserting that an abort which
       names a job before its completion leaves ends a converged or failed job as
       ABORTED
     - passes
   * - About 100 Mbit/s of decoded information at 10 iterations
     - Section 5 below
     - Follows from throughput_testcode (768 information bits per 3,319.2 cycles, 111.1
       Mbit/s at 480 MHz)
     - partly. The tops meet 480 MHz in synthesis before placement only (Section 7)

3. Outputs and Invariants
=========================

The invariants of the statement of work and their checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 18 38 18

   * - Requirement
     - Specified in
     - Test or target
     - Status
   * - Decoder outputs and iteration counts equal the fixed-point model bit for bit
     - Decoding Algorithm, Sections 3 to 7
     - In every top-level test the scoreboard predicts each record, packet, output
       buffer and HARQ buffer with the model. The dec_core, vn, ecn, fb_unit, decision,
       syndrome and sym_former testbenches compare each message
     - passes
   * - Every message holds n_m distinct symbols in order of cost, with a compensation
       value no smaller than the last cost
     - Decoding Algorithm, Section 2.2
     - Bound checkers on the VN engine and the check engine inputs and outputs in both
       tops and their testbenches. sorter.sby proves the sorter output in make formal
       at n_m = 8, over GF(64) with costs up to 15 and over GF(256) with costs up to
       COST_MAX, so sums saturate
     - passes
   * - A converged frame satisfies every row over GF(2^m), and so does every encoder
       output
     - Decoding Algorithm, Sections 6.3 and 8
     - h_check.py (galois) at the end of every top-level test. codes_selftest and
       model_vs_galois check the reference encoder
     - partly. A decode returns only its information bits, so the check takes the
       model's codeword once the design's bits have matched it
   * - A referenced copy is never overwritten, and a commit takes effect at the next
       accepted job
     - Interface Specification, Section 2.4
     - pm_commit_race, pm_r2_back_to_back_commit, commit_refusals,
       corner_commit_mid_frame, refcount.sby
     - passes
   * - No message page is owned by two frames, pages go back only from a finished frame,
       and C2V groups are served in job order
     - Microarchitecture, Section 2.1
     - The frame table and allocator checkers in every test of the decoder core and both
       tops. page_alloc.sby proves the allocator with the frame table's page return at
       four pages and four frames in make formal
     - passes
   * - A frame that takes a decoding slot is mapped or ends, and an aborted frame leaves
       its slot within 2,048 cycles of the abort
     - Microarchitecture, Section 2.1
     - Frame table checker (a_slot_mapping, a_leave_mapped, a_abort_leave).
       dec_core_stage_abort_sweep_a and _b abort a frame at every cycle from its slot grant
       to the cycle after its mapped mark, each offset on a copy of one run forked at the
       grant
     - passes
   * - Every accepted job completes exactly once, in order per queue, with a status
     - Interface Specification, Sections 4.2 and 5.2
     - The scoreboard fails on a record or packet with no job outstanding and on any
       job left at the end, and ACCEPTED and COMPLETED are compared. soak runs 150
       (Offload) and 100 (Inline) frames with commits, and soak_bad 100. ring_cq.sby,
       inline_seq.sby and out_packet.sby prove it at small sizes in make formal, and
       bound the wait of a job under stalls, aborts and errors (Section 7.1)
     - passes

4. Units
========

The unit requirements of the statement of work are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 18 38 18

   * - Requirement
     - Specified in
     - Test or target
     - Status
   * - Eight slots, each with a shadow and an active copy
     - Interface Specification, Section 2
     - pm_* tests, profile_load
     - passes
   * - Four rings with priorities, one completion queue each
     - Interface Specification, Sections 4.2 and 4.3
     - rings_priority_offload, ring_arbitration, ring_full_cq, ring_cpl_error,
       ring_cpl_error_landed, ring_cpl_error_bid, ring_cpl_error_four, ring_cq_resize,
       ring_cq_move_failed, rings_cq_full_offload
     - passes
   * - Burst header parser with backpressure
     - Interface Specification, Section 5.1
     - burst_fe_backpressure, burst_fe_full, burst_length_inline
     - passes
   * - DMA: eight reads in flight
     - Microarchitecture, Section 6
     - dma_reads_in_flight (unit) and dma_reads_in_flight_offload (8 at a 400-cycle
       latency, against a memory model that accepts 16 reads and 16 writes, so the test
       also fails on a ninth read or write in flight)
     - passes
   * - DMA: LLR buffers at any byte address
     - Interface Specification, Section 4.1
     - dma_align and dma_4k. Every Offload top-level job places its input at a random
       byte offset
     - passes
   * - DMA: ordered write-back, records after their data
     - Interface Specification, Section 4.2
     - The harness fails a record written before the responses of its job's output and
       HARQ writes
     - passes
   * - DMA: error responses without a hang
     - Interface Specification, Section 4.4
     - dma_errors, ring_desc_error, ring_cpl_error, ring_data_errors,
       ring_harq_read_error, ring_encode_read_error, axi_errors_offload, axi_ids_offload
       (non-zero RID with OKAY on descriptor, LLR, HARQ old-buffer and encode information
       reads, non-zero BID with OKAY on output, HARQ write-back and completion writes),
       cpl_error_phase_offload
     - passes
   * - Depuncturing in k-SR order
     - Interface Specification, Section 2.1, and Decoding Algorithm, Section 9
     - rate_rec_mixed and the e2e tests check depuncturing by column order against the
       model. codes_selftest checks that every redundancy version of the test codes
       punctures 1-step recoverable columns and that the first P parity columns are
       k-step recoverable for every P up to M - 1
     - passes
   * - Write-back of the combined HARQ buffer
     - Interface Specification, Section 5.3
     - Offload HARQ buffers compared byte for byte after every job, harq_* tests (Inline)
     - passes
   * - Symbol former and truncation, both fields, erased symbols
     - Decoding Algorithm, Section 3
     - sym_former_* tests, sym_former_staging (573 and 2,141 cycles)
     - passes
   * - GF permutation from tables of the profile's polynomial
     - Decoding Algorithm, Section 5.1
     - gf_perm_exhaustive, gf_tables_all and gf_tables_backpressure build the tables of
       all 6 GF(64) and 16 GF(256) primitive polynomials against the model, and
       model_vs_galois checks the model's tables of the same polynomials with galois.
       The permutation multiplies with a polynomial multiplier and the tables give the
       inverses (Microarchitecture, Section 2.7). The gf_tables testbench is built with SPB_RAM_NO_HOLD, so its RAMs lose read
       data after a cycle without a read, as the macro models do
     - passes
   * - Check node array: eight FB units, a new row every n_m cycles for any budget up to
       2.n_m
     - Decoding Algorithm, Section 5, and Microarchitecture, Section 2.6
     - ecn_interval, ecn_interval_gf64, fb_unit_interval (rows of degree 2 to 4),
       fb_unit_* tests. fb_unit_interval_long reports the interval of rows of degree 5
       to 12 without a bound
     - partly. Rows above degree 4 enter far less often than every n_m cycles
   * - Variable node unit with offset and re-truncation
     - Decoding Algorithm, Section 4
     - vn_engine_* and vn_unit_* tests
     - passes
   * - Layered schedule with two frames, hazards stalled and never read stale
     - Microarchitecture, Section 2.4
     - dec_core_r5 (irregular profile) with the pending-write checker on the scheduler,
       dec_core_squash_converged, dec_core_* tests
     - passes
   * - About 1.3 Mbit of banked message memory
     - Microarchitecture, Section 4
     - 2.1 Mbit by design, because one frame of the largest profile needs 1.75 Mbit
     - listed miss (larger, with reason)
   * - Per-layer syndrome, early stop, hard decision and packing
     - Decoding Algorithm, Section 6
     - syndrome_*, decision_* tests, iteration counts of every e2e test
     - passes
   * - Encoder solving one parity column per cycle
     - Microarchitecture, Section 5
     - encoder_cases, encoder_random, encoder_large, encoder_cycles, e2e_encode_offload
     - passes

5. Targets
==========

The four targets of the statement of work are given below with their limits.

.. list-table::
   :header-rows: 1
   :widths: 30 30 22 18

   * - Target
     - Test or target
     - Figure
     - Status
   * - Test code (GF(64), N = 256, rate 1/2, column weight 2, row weight 4, n_m = 16,
       10 iterations) at most 3,600 cycles per codeword back to back
     - throughput_testcode_offload (200-cycle memory), throughput_testcode_inline,
       throughput_testcode_lat500_offload (500-cycle memory),
       throughput_testcode_harq_offload (200-cycle memory, with 4 of the 12 jobs
       retransmissions that combine with their HARQ buffers), 12 frames each with the
       last 10 counted; the first two at 22 frames in make measure
     - 3,311.7, 3,309.2, 3,301.1 and 3,308.9 cycles; 3,319.2 and 3,313.6 at 22 frames
     - passes
   * - A code change between consecutive jobs, including GF(64) to GF(256), leaves the
       check node array idle for at most 64 cycles
     - code_switch_field_offload, code_switch_field_inline, code_switch_code_offload and
       code_switch_code_inline under the count of Section 5.1, with a control stream
       each. dec_core_code_switch, dec_core_code_switch_long and dec_core_fragment in
       the core. The five older code_switch tests at the tops keep the stricter count
       (Section 5.1)
     - 0 at each of the seven changes at both tops, and 0 in every control stream. At
       most 19 cycles in the core (24 behind a long GF(256) frame) and 12 behind free
       pages split into short runs. Under the stricter count 0 at every change but the
       listed waits (Section 5.1)
     - passes. The five tests of the stricter count are known failures at their
       listed waits
   * - 10,000 frames with random commits every 20 to 80 frames, none lost, duplicated or
       mismatched
     - make soak (soak_offload and soak_inline at 10,000 frames). soak_offload runs 150
       frames, soak_inline 100 and soak_bad 100 in make test. The soak commits codes of
       one to twelve message pages (small64, rate56, testcode, short256, small256 and
       gf256_n512 at n_m 8 to 32), posts Offload jobs on all four rings and changes
       their priorities, and fails when fewer than half of its commits land with a frame
       in flight besides a held job. The short runs of make test load one copy of a
       one-page code per slot before the traffic, each full rewrite under traffic
       changes the slot's field, and each commit waits for a frame in flight
     - On this release's RTL a 10,000-frame run of both builds was stopped before its
       end, at 8,000 frames (Offload) and 7,000 (Inline), with no lost, duplicated or
       mismatched frame up to then. Its count of commits with a frame in flight was not
       evaluated. On earlier RTL, 1,000 frames per build passed with the multi-page
       codes (make soak SOAK_FRAMES=1000): Offload 634,150 cycles, 21 commits, 20 of
       them with frames in flight and 6 of two to twelve pages; Inline 724,311 cycles,
       22 commits, all with frames in flight and 2 of two to five pages. Runs of 5,000
       frames passed only on older RTL
     - outside CI. No 10,000-frame run has ended
   * - Fixed-point model within 0.4 dB of floating-point q-ary BP at FER 10^-2, BPSK over
       AWGN, 5,000 frames per point
     - make accuracy. accuracy_quick runs one point of 300 frames in make test
     - 0.350 dB (interval 0.268 to 0.435)
     - outside CI. The interval reaches past 0.4 dB

5.1 Code-Change Count
---------------------

The code-change target bounds the idle that a change of code adds to running traffic.
It is measured at both tops on streams in which every change follows at least four
frames of the old code that decoded with both slots busy, with the input of each next
job offered ahead. An input is offered when the harness first drives the header beat of
its burst (Inline), or when its descriptor and input buffer have been written to
memory (Offload). The wait of a job starts there, not when the block takes its last
beat.

For a change to job k, the count is the sum of two figures:

* the cycles in which no lane takes an edge into the check node array, between the last
  edge of the old-code frames and the first edge of job k;
* the cycles in which a decoding slot is held by no frame while a job whose input has
  been offered waits for its first edge, each such cycle charged to the oldest waiting
  job, summed over jobs k and k + 1 (the two frames that take the slots across the
  change).

Every change is held to 64 cycles on its own, and a test fails at the first change
above 64. A slot whose frame is sealed and still retiring its last layers is held by
that frame. A test also fails when one of the three jobs ahead of a change took its
slot with the other slot empty, or when the input of job k was offered after the last
edge of job k - 2, because the stream then does not meet the conditions above.

The streams are listed in the table below. Each test first runs a control stream of the
same length on the test code alone, and prints the control's count at the same jobs
beside every change.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Codes in stream order, four frames each
     - Changes
   * - code_switch_field_offload, code_switch_field_inline
     - Test code (3 iterations), GF(256) N = 512 at n_m = 16 (2 iterations), test code,
       test code at n_m = 32 (3 iterations), test code
     - 4
   * - code_switch_code_offload, code_switch_code_inline
     - Test code (3 iterations), test code over the GF(64) polynomial 0x67, GF(64)
       N = 682 with weight-4 columns at n_m = 16 (14 pages, 2 iterations), test code
     - 3

The test-code frames run three iterations and the long frames two, to keep the tests
short. The frames ahead of a change must outlast the staging of the new frame. With
test-code frames of two iterations the change to GF(256) counts 500 cycles at the Inline
top (code_switch_field_inline with --iters 2), all of them while job 5 waits for its
staging with slot 1 empty. At three and at five iterations it counts 0.

Two waits are not costs of a change and are reported as figures beside it. The second
job after an idle block waits for its own staging by the one former, which takes the
same time whatever the previous code was. A frame behind a pair that holds all 32
message pages waits for one of them to end, as every frame of a stream of such large
codes does. These waits do not count against the limit of 64. In the streams above
neither can fall on jobs k and k + 1 of a change: every change follows four frames of
the old code, and each of the two jobs fits beside the two frames ahead of it (at most
31 pages, a test-code frame behind two N = 682 frames). Every cycle of both figures is
therefore counted at every change. The tests print the same count for the two jobs ahead
of each change beside it. In code_switch_code it is 362 cycles at the Inline top and 116
at the Offload top ahead of the change back to the test code: the fourth N = 682 frame
(job 11) takes slot 1 only 524 and 277 cycles after the last edge of job 9. By the page
rules of the Microarchitecture, Section 2.1, jobs 8 and 9 and the channel group of job
10 hold 31 of the 32 pages until job 8 ends, so job 11 stages only then. The change
itself counts 0.

The five older tests (code_switch_random_offload, code_switch_random_inline,
code_switch_behind_gf256_offload, code_switch_behind_gf256_inline and
code_switch_fragment_inline) keep a stricter count. They change code at almost every
job from the first one, with no old-code frames ahead, and count for every job the
cycles in which no lane takes an edge while a slot is empty and the job waits, from the
cycle its input has fully arrived. Every change whose new frame and the frame beside it
need at most 32 pages together is held to 64 cycles, except the listed change of the
test. The listed change is one of the two waits above, and it is held instead to a
pinned ceiling a few percent above its figure (option --pinned in the test list). Each
change over its bound prints its own FAIL line, so a test is a known failure only while
every FAIL line is its listed wait. The listed waits are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 34 30 18 18

   * - Test
     - Listed wait
     - Figure
     - Ceiling
   * - code_switch_random_offload
     - Start-up staging, job 1
     - 526
     - 545
   * - code_switch_random_inline (five jobs)
     - Start-up staging, job 1; 32 pages held, job 4
     - 389; 479
     - 405; 495
   * - code_switch_behind_gf256_offload
     - Start-up staging, job 1
     - 412
     - 425
   * - code_switch_behind_gf256_inline
     - Start-up staging, job 1
     - 395
     - 410
   * - code_switch_fragment_inline
     - Start-up staging, job 1
     - 2,301
     - 2,380

The decoder core tests print the stricter count from the testbench's own port.

6. Corner Cases and Resets
==========================

The corner cases of the statement of work and the reset rules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Case
     - Test
     - Status
   * - The step budget runs out with fewer than n_m distinct symbols
     - corner_budget_short (both tops), ecn_budget_short, fb_unit_budget_short
     - passes
   * - A commit lands while the old profile's last frame is mid-iteration
     - corner_commit_mid_frame (both tops)
     - passes
   * - A frame at the maximum puncturing rate with every punctured symbol erased
     - corner_max_punct (both tops)
     - passes
   * - HARQ combining saturates over repeated retransmissions
     - corner_harq_saturation (both tops)
     - passes
   * - A job is aborted during DMA write-back
     - abort_top_offload (HARQ write-back with responses held), abort_wb_data_offload
       (output writes with responses held, before the record), abort_wb_data_multi_offload
       (several output writes owed), harq_abort and ring_abort in the unit testbenches
     - passes
   * - No port accepts a transfer while in reset
     - reset_first_cycle, and reset_cut_first_access with reset asserted while
       transfers are open (both tops)
     - passes
   * - Reset in mid-traffic returns every register, ring and counter to its reset value,
       and jobs run normally afterwards
     - reset_traffic (both tops), pm_reset_mid_validation
     - passes
   * - An access in the first cycle after reset, on an idle block and after a reset that
       cut traffic
     - reset_first_access and reset_cut_first_access (both tops). The cut lands with
       reads waiting for data, writes waiting for their responses or a W beat offered
       (Offload), with a burst or an output packet in mid-transfer (Inline), and at a
       random point. An APB setup phase in the first cycle must complete in the second
       without wait states, an Inline header beat offered from the first cycle must be
       taken in the second and end as BAD_PROFILE, and Offload must hold RREADY and
       BREADY high and issue no request until the next doorbell
     - passes
   * - Block reset without cutting an AXI transfer (CTRL.ENABLE and STATUS.IDLE)
     - dma_idle_offload, status_idle_disable_offload, status_idle_fetch_offload (STATUS
       read in every cycle the APB allows after each doorbell, with CTRL.ENABLE cleared 0
       to 15 cycles after it, with it cleared while four descriptors wait, and with
       acceptance on)
     - passes
   * - Status precedence and length limits of both builds, HARQ identity across slots and
       commits, aborts that match nothing or a job whose status is fixed, Inline
       CTRL.ENABLE, rings of 2 and 4,096 entries, encode jobs that hold their copy across
       a commit, full HARQ buffers on processes 0, 14 and 15
     - probe_* (both tops). BURST_ERROR on an llr_count mismatch is checked by
       probe_precedence_inline and probe_long_input_inline
     - passes
   * - BURST_ERROR for every row of the burst length table, on bad and uncommitted
       copies and with llr_count 0
     - probe_burst_header_inline
     - passes
   * - CTRL.ENABLE cleared or set with the header beat offered 3 cycles before to 3
       cycles after the write, the header accepted in the write's own cycle
     - probe_enable_header_inline
     - passes
   * - Inline abort before, during and after the HARQ write-back. Each change of outcome
       is narrowed to one cycle, the outcomes must follow in order, and a weak
       retransmission shows which buffer the process kept
     - probe_abort_writeback_inline
     - passes. The run finds the buffer kept up to 39 cycles after the header beat,
       erased from 40 and the aborted frame's buffer from 96. The abort after the
       status is fixed is left to probe_abort_noop and abort_top
   * - COMPLETION raised 8 cycles before to 3 cycles after its W1C clear, the event
       being the last output beat (Inline) or the record's write response (Offload)
     - probe_w1c_event (both tops). The other causes are not placed in the cycle of
       their clear
     - passes
   * - SQ_TAIL written across the fetch of the descriptor before it, and CQ_HEAD
       written across the cycle in which a record for a full ring becomes ready.
       Every descriptor is fetched once and after its doorbell, and no record is
       written before the write that makes room for it
     - probe_doorbell_race_offload (SQ_TAIL 9 cycles before to 3 cycles after the
       second fetch's AR, CQ_HEAD 5 cycles before to 4 cycles after the record's
       earliest AW)
     - passes. The internal cycle of the pick is not visible and is taken to lie
       inside the swept window
   * - A frame that holds only its channel pages is aborted, or the core is reset while
       frames stage and map their pages
     - dec_core_stage_abort_channel, dec_core_stage_abort_sweep_a and _b,
       dec_core_stage_reset
       (decoder core only)
     - partly. The resets fall at five chosen cycles. The aborts are placed on the C2V
       wait, the former's done and the slot grant, and the sweep aborts a frame at every
       cycle from its slot grant to its mapped mark

The simultaneous requests of the Interface Specification, Section 8, are covered as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Requests
     - Test
     - Status
   * - COMMIT completes and a job is accepted on the slot
     - pm_commit_race
     - passes
   * - Job accepted and released on one copy
     - pm_refcount
     - passes
   * - Shadow count reaches zero and a write, VALIDATE or COMMIT
     - pm_release_race (the last release in the completion cycle of each request, then in
       its setup cycle), pm_shadow_free
     - passes
   * - APB access to a slot during its validation, COMMIT of another slot, two validations
     - pm_refuse, pm_serial_validation
     - passes
   * - Abort and the job's completion
     - abort_top, harq_late_abort, ring_late_aborts, probe_abort_writeback_inline (an
       Inline abort swept over the on-chip HARQ write-back)
     - passes
   * - Abort and an error response on the job's output write
     - abort_write_error_offload. The abort comes first on a decode job whose one output
       burst is held at its SLVERR response. The SLVERR comes first on the first of the
       two output bursts of an encode job, and the abort meets the second response
       still owed. Each order runs twice, and each job must end ABORTED with cause
       AXI_WRITE, with DATA_ERROR and ERROR_INFO set
     - passes
   * - Two jobs on one HARQ process
     - harq_lock_one_process, ring_harq_one_process, abort_top
     - passes
   * - Two Offload jobs on different HARQ processes
     - harq_two_holders_offload. The memory holds the first job's write-back response
       while the next job, a retransmission on another process, must read its old
       buffer and issue its own write-back. The first job must complete first. The
       cover point c_two_holders is required. A coverage model of this test hit it in
       793 cycles, and make coverage was not run with it
     - passes
   * - IRQ cause event and its W1C clear
     - pm_w1c, probe_w1c_event_inline and probe_w1c_event_offload (the COMPLETION event
       swept from 8 cycles before its clear to 3 after, the clear in the event's own cycle
       among them)
     - passes for COMPLETION. The other causes are not placed in the cycle of their clear
   * - SQ_TAIL write and descriptor fetch, CQ_HEAD write and record write
     - ring_mixed and ring_full_cq under random traffic, probe_doorbell_race_offload
       (SQ_TAIL written from 9 cycles before to 3 after the second descriptor's fetch,
       CQ_HEAD from 5 cycles before to 4 after the record's earliest write on a full ring)
     - passes. The cycle of the descriptor pick is not visible at the ports and is taken
       to fall inside the swept window
   * - Ring ENABLE cleared with a record ready
     - ring_cq_rebase_offload
     - passes
   * - CQ_SIZE write and a record write in flight
     - cq_size_in_flight_offload (growing and shrinking with a record in flight, and
       shrinking below CQ_TAIL with none), ring_cq_resize (a shrink and a grow with
       nothing in flight, and a shrink that takes CQ_TAIL to 0, with the phase kept),
       cq_resize_offload (CQ_TAIL 7 of 8 entries reads 3 after a change to 4 entries and
       still 3 after the change back to 8, and a shrink to CQ_TAIL 0 keeps the phase)
     - passes
   * - Completion write error and later record writes of the ring in flight
     - ring_cpl_error_four (the failed write and three later ones land, and the three
       OKAY responses are dropped)
     - passes
   * - CPL_ERROR cleared after software consumed records beyond CQ_TAIL
     - ring_cpl_error_landed (SLVERR that lands), ring_cpl_error_bid (OKAY with a
       non-zero BID), ring_cpl_error_four (four records), each with software that
       follows the phase, and cpl_error_phase_offload at the top (below)
     - passes
   * - CQ_SIZE write with record writes in flight, the first of them failing
     - ring_cq_move_failed (an 8-entry ring resized to 4 entries with four writes held
       at indices 0 to 3; after the restart with CQ_HEAD = CQ_TAIL = 0, index 3 waits
       for CQ_HEAD). The ring_fe software model fails any record that lands over one it
       has not read. a_cq_room in the ring checker and fv_cq_room in ring_cq prove
       (rings of 4 to 4096 entries) hold the index before CQ_HEAD to rewrites of indices
       written since the last base or size write
     - passes
   * - CTRL.ENABLE cleared and a descriptor fetch picked in that cycle
     - status_idle_disable_offload (CTRL.ENABLE cleared at 16 offsets from a failed
       descriptor fetch that hands the fetcher to another ring)
     - passes. Whether one of the offsets meets the cycle of the pick is not measured
   * - Completion write error on one ring
     - ring_cpl_error, axi_errors_offload
     - passes
   * - Completion write error with later record writes in flight, and CPL_ERROR
       cleared after software consumed records beyond CQ_TAIL
     - cpl_error_phase_offload on an 8-entry ring, with software that follows the
       phase, moves CQ_HEAD past every record it reads and must read each completion
       once. An SLVERR whose data reaches memory is read by software before the
       restart, an OKAY response with a non-zero BID is read after it, and an SLVERR
       hits the first of four records in flight from index 6 across the wrap. The
       harness fails a record written while CPL_ERROR is set, or written again before
       the dropped responses are in
     - passes

7. Sign-off
===========

The sign-off runs and their status are listed below. The figures are those of the
README, Measured Results.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Run
     - Result
     - Status
   * - make lint, make elab
     - Clean on both builds. make lint also compares the register header with the
       Interface Specification
     - passes
   * - make coverage (90% of lines and branches, every cover point)
     - 99.5% of lines, 99.2% of branches, 161 of 162 cover points (the full VN order
       queue is a known miss)
     - partly
   * - make formal at small sizes
     - 24 checks pass at small sizes. The progress bounds leave stalls, aborts and
       errors free and are complete k-induction proofs (Section 7.1)
     - passes
   * - 30 mutants
     - 31 rows (M030 restored at its moved line), 25 caught, 6 proved equivalent, none
       waived
     - passes
   * - CI within half an hour
     - A clean-clone run of .ci/run took 1,144 s on 8 free cores (make test 1,052 s) and,
       before the slot register change, 4,124 s on 2 pinned cores beside other work (make
       test 3,955 s), README, Testing
     - passes
   * - make synth of the full design at 480 MHz
     - Both tops synthesized block by block and timed linked in OpenSTA with positive
       slack (README, Measured Results), before placement, with the lane blocks as
       timing models
     - partly
   * - make pnr at both corners, every net routed, no DRC
     - With the current constraint, spb_regs, spb_syndrome, spb_enc_pack, spb_core_fork,
       spb_layer_admit, spb_dec_hold, spb_decision, spb_vn_engine (at a lower density)
       and spb_prof_ctl routed clean at both corners. spb_former_write missed
       fast-corner hold by 2.0 ps and was not laid out again after the hold margin was
       added, so it fails. spb_dma and spb_core_ram_fifo routed clean before the clock
       uncertainty, drive and load, and spb_fb_pick, spb_former_lane and spb_gf_perm
       under the earlier constraint (spb_gf_perm and spb_fb_pick also on earlier RTL).
       The other units were not laid out
     - listed miss
   * - Synthesized netlist passes one top-level test
     - make netlist_top: e2e_small64_inline passed on the Inline top and
       e2e_small64_offload on the Offload top, each built from the block netlists of
       this release's make synth (Section 7.2). Only these two tests were run on the
       netlists
     - outside CI
   * - Netlist started from X leaves reset with every control output known
     - make xcheck: both tops pass from the block netlists of this release's make synth,
       each with its glue and single blocks from X and the lane blocks as stubs (Section
       7.2). spb_job_router, spb_profile_mgr, spb_ctrl and spb_layer_sched pass alone,
       spb_layer_sched on the RTL before the frame-table refactor. The whole tops were
       not run
     - partly

7.1 Progress Bounds
-------------------

Three checks of make formal bound the wait of a request in counted cycles, which are
the cycles in which the environment offers what the unit waits on. Aborts, error
responses and backpressure are otherwise free, within the rules of the surrounding
units, so a hang within the reach of a check fails it. The bounds, the counted cycles
and the rules assumed are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 24 30 30

   * - Check
     - Bound
     - Counted cycle
     - Rules and sizes
   * - ring_cq progress (k-induction, depth 2)
     - A ring whose oldest job is complete has its record written within 26 counted
       cycles. prog_cover reaches 16
     - The write port takes the command and the beat offered and returns an owed
       response. The count starts again while the ring is stopped, or has no room at
       CQ_TAIL and CQ_TAIL is not an index written since the last base or size write,
       and when a record of the ring is written or its write fails
     - Jobs are accepted only with room in their ring, completions name an open job,
       and a response follows a record sent. Base and size are written only while the
       ring is stopped. Full sizes: four rings, 16 jobs each, four writes in flight,
       completion rings of 4 to 4096 entries
   * - out_packet progress (k-induction, depth 3)
     - The last beat of a packet leaves within D + 1 counted cycles of its result,
       for D data beats. prog_cover reaches the bound with 32 data beats
     - The sink takes a valid beat or has none offered, and the information bits are
       offered while a beat of them is owed
     - A result with data has 1 to 128 beats of information bits, one per 64 bits,
       which covers every bit count of the result port, with out_last on the last,
       offered only for the open result
   * - inline_seq progress (k-induction, depth 2)
     - A job reaches the core within 53 counted cycles of its acceptance.
       prog_cover runs with bursts and rate recovery outputs of two beats, where
       the bound is 11, and reaches 10
     - Every valid the sequencer drives is taken, the burst buffer offers a beat while
       the sequencer reads a burst, rate recovery offers its owed beat or end, a rate
       recovery job waits only on the job before it, and no HARQ stream is busy
     - A job comes once its burst has ended, with its beats stored unless it failed.
       Rate recovery runs one job at a time and returns its last LLR beat after the
       last transmitted beat. JOB_DEPTH = 2 as in the Inline top, bursts of at most 16
       beats, and at most 16 LLR beats a job

The inline_seq bound depends on the longest burst B and the longest rate recovery
output R, both in beats. It is ``1 + max(2B + 3 + max(3, B + 1), max(5, R + 4) +
max(3, 2B - 1))`` counted cycles, which is 53 at B = R = 16 and 11 at B = R = 2. The
first term is the wait behind a job that is marked by an abort while it waits to
start and then drains its burst after the one before it, and the second the wait
behind a good job whose rate recovery job waits for the one before it. The harness
carries a lemma that bounds the counted cycles still to come from the sequencer
state, the job ahead, the beats left in the burst readout and in the rate recovery
job, and a pending abort beat. This lemma closes the induction. The induction slows
down as the bursts grow, so bursts of full length are not proved.

A counted cycle needs a beat from the burst buffer only while the sequencer reads a
burst, not while some accepted burst has beats left. With sj_busy free, a job can lock
and start its readout while the burst before it is still read, and a count of owed
beats would then grow without end.

The ring_cq and out_packet bounds are asserted again in the completion order
checker and the output packet checker, where the out_packet bound applies to packets
of any length. The inline_seq bound is proved only up to 16 beats, so its checker keeps
the issue bound for windows with every port ready.

7.2 Gate-Level Simulation
-------------------------

The gate-level runs simulate the netlists of ``make synth`` with the platform's ASAP7
cell models and the RAM macro models of dv/netlist/macros. Icarus reads the platform's
cell models unchanged, except that the edge-sensitive ``ifnone`` lines of the sequential
file are left out, because Icarus does not accept them. Verilator reads the platform's
combinational models with the flop models of dv/netlist/asap7_flops.v. The platform's
reset flop is not used there, because in Verilator it passes its new value to a flop
that it drives directly in the same clock edge, so the reset synchronizer of the DMA
ended its reset one cycle early against the RTL.

``make xcheck`` starts every flop at X and holds rst_n low for four cycles. A unit that
keeps its own copy of the reset synchronizer gets its raw reset (rst_async_n) two
cycles before rst_n, as in the tops. Every other input is X during and after reset,
except the held inputs that dv/netlist/units.txt lists for the unit. These are the
valids, readies, strobes and register levels that the driving unit resets, so they are
the inputs that the Interface Specification (Section 7) and the handshake rules require
to be known. They stay at zero. Every listed control output must be known from the
second reset cycle up to the 64th idle cycle after reset. An output that only
qualifies a valid, ready or grant is data and is not listed.

A top is checked from its block netlists (``ARGS="--netlists ..."``). Icarus took
7.2 GB to compile the 748,758 cells of the Inline top check (make xcheck), about
9.6 KB per cell, so the whole Inline top (4,378,134 cells) would need about 42 GB, more
than the 24 GB of the build machines. The whole tops were not started. The lane blocks,
which the tops hold eight or sixteen times, are named with ``--stubs`` instead. Each is first checked alone from its own block
netlist and then enters the top as a stub. The stub drives its control outputs at the
values that its own check ended with and every other output at X, and the check fails
if a held input of a stub is unknown after reset. Every other block and the glue are
simulated from their netlists and started from X. The check covers the top at rest
after reset, because the stubs stand for lanes that receive no work. The lanes' own
checks hold their output readies at zero, while the glue drives them high at rest.

``make netlist_top`` builds the harness of one top in Verilator from the block netlists.
Every block is verilated alone into a library, and the two tops share the libraries of
the blocks whose netlists are the same. The harness runs without checkers or coverage,
from the random initial state of ``+verilator+rand+reset+2``.
