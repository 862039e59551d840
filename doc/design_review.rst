==================================
Sprayberry-NBLDPC Design Review
==================================

The architecture was reviewed before design work by reading the requirements and the
plan and working concrete cases through it. Each finding below gives the failing case,
its severity, the change that was made, and the test or run that covers it. Test names
refer to the test list of ``make test``.

1. Findings
===========

The findings and their status are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The test code at 10 iterations with B = 2.n_m costs 160 layers of 32 cycles, 5,120 cycles per codeword against 3,600, and the VN step ranks 2.n_m candidates at one per cycle.
     - high
     - Two sorter contexts per check engine on alternate steps, VN engines take two candidates per cycle, B at most 2.n_m. A layer latency of 128 cycles was the planning budget toward the throughput target and is not a requirement, so the latency is reported without a bound.
     - ecn_interval and fb_unit_interval measure the step and row interval at B = n_m and 2.n_m; dec_core_throughput measures cycles per codeword in the core, throughput_testcode_offload and throughput_testcode_inline at the tops (target 3,600); dec_core_layer_latency reports the layer latency.
   * - R2
     - A second COMMIT with no new load rewrites the derived fields of a copy that jobs still read.
     - high
     - VALIDATE and COMMIT are refused with PSLVERR while the shadow is referenced, and validation is a separate command.
     - pm_r2_back_to_back_commit; commit_refusals_inline and commit_refusals_offload at the top.
   * - R3
     - A failed completion write on one ring blocks the single retire queue, so healthy rings stop.
     - high
     - One completion queue per ring, sized for the ring's 16 jobs in flight; an error stops only its ring.
     - ring_full_cq and ring_cpl_error; the per-ring completion order proof of make formal; rings_cq_full_offload at the top (ring 0 holds three records and sixteen held jobs while the other rings finish).
   * - R4
     - A retransmission's HARQ read overtakes the previous job's write-back on AXI and combines stale data.
     - high
     - Per-process lock from the first buffer access until write-back and read by the former, or invalidation.
     - harq_lock_one_process and ring_harq_one_process; at the tops abort_top (an abort in the HARQ write-back, then a retransmission on the process) and corner_harq_saturation (six transmissions on one process).
   * - R5
     - After a long layer, four short layers retire first and the layer at distance 5 reads a stale message.
     - high
     - Layer g issues only when every layer up to g - 4 has all its results in and layer g - 8 has retired, besides the masked hazards of distances 1 to 4.
     - dec_core_r5 on the irregular profile, with the pending-write checker bound to the scheduler.
   * - R6
     - Fixed 2,048-word regions reject in-spec profiles such as GF(256) N = 512 at n_m = 32.
     - high
     - Message memory of 32 pages of 256 words; a frame takes any free pages through a per-frame page table and returns them when it finishes decoding.
     - dec_core_r6; e2e_large_frames_inline and e2e_large_frames_offload.
   * - R7
     - A one-hypothesis-per-cycle former stages a test frame in 16,384 cycles and idles the array at a code change.
     - high
     - Eight former lanes, one symbol per lane every n_m + 1 cycles from two sorted half lists.
     - sym_former_staging and the other sym_former tests (both fields, erased symbols).
   * - R8
     - The encoder fetches rows in parity order from a layer-ordered table and needs two multipliers in its loop.
     - medium
     - A scan pass builds the encoder's own tables, then one parity column per cycle with one multiplier.
     - encoder_cases, encoder_random and encoder_large; e2e_encode_offload.
   * - R9
     - Columns of weight 3 or 4 need extra edge-table reads for their links, so two frames on one copy contend for the one-port table.
     - medium
     - Accepted as a stated limit; no target applies to such codes.
     - dec_core_r9_one_copy and dec_core_r9_two_copies measure the stall.
   * - R10
     - A full-size soak, 30 top-level mutant builds and the accuracy sweep exceed the CI budget.
     - medium
     - Short profiles in the soak, unit testbenches catch mutants, batched BP.
     - Step times printed by the CI script; accuracy_quick in make test and the full sweep in make accuracy.
   * - R11
     - A layer issued after the converging layer can change a decision before it is squashed, so a converged frame packs a decision that fails another row.
     - high
     - Decisions and row results are held per layer and applied at in-order retirement; a squashed layer's decisions and row results are dropped, and its C2V writes land only in its frame's own pages, which are never read again.
     - dec_core_squash_converged reproduces the case (a squashed weight-3 layer decides two info columns differently after the frame converged in its weight-12 layer) and the output matches the model; every dec_core and e2e test compares decisions and iteration counts with the model.
   * - R12
     - An abort before write-back leaves the HARQ lock held for ever; an abort after its own write-back invalidates a buffer that the next job already locked.
     - high
     - An abort touches the buffer only while its job holds the lock, invalidates it if its write-back had begun, and always releases the lock.
     - harq_abort, harq_late_abort and harq_abort_at_issue; abort_top_offload and abort_top_inline at the top.
   * - R13
     - Jobs accepted between the COMMIT write and the end of validation still take the old copy, so a commit does not take effect at the next job.
     - high
     - VALIDATE is a separate command with a done status; COMMIT only flips to a validated shadow, in the cycle its APB write completes.
     - pm_commit_race (a job accepted in the COMMIT cycle takes the old copy).
   * - R14
     - Two frames that each need two of three regions cannot overlap, so staging the second idles the array for over 2,000 cycles at a code change.
     - high
     - 32 pages of 256 words from a free-page map through a per-frame page table, so the stated pair (16 and 12 pages) stages during the first frame wherever the free pages lie.
     - Open for pairs above 32 pages (Section 2): in dec_core_large_pair_wait a 16-page frame behind the 27-page frame waits 32,647 cycles to stage. dec_core_code_switch measures at most 20 idle cycles at a code change (limit 64), because a slot takes its next frame while the previous frame's last layers finish. At the tops, code_switch_random_offload and code_switch_random_inline change field, N and n_m at random and count every idle cycle with a slot empty while a job waits (Verification, Section 5).
   * - R15
     - Full-length GF(64) codes of column weight 4 need 2,728 edges, 341 table words and 6,820 message words.
     - high
     - E_MAX 2,728, 12-bit links, column weights outside the entry, 384-word edge tables, 8,192-word message memory.
     - pm_derived_largest (2,728 edges); dec_core_largest and core_largest_frame_offload decode a frame of 2,728 edges (27 pages); dec_core_r6 and e2e_large_frames decode frames of up to 2,045 edges.
   * - R16
     - Short codes such as N = 16 over GF(256) cannot be arranged in layers of eight disjoint rows.
     - medium
     - A layer holds one to eight rows, closed by a layer_last bit in the edge entry; idle lanes stay unused.
     - pm_derived_short256 and pm_derived_rate56; short256 frames in the dec_core tests.
   * - R17
     - A HARQ buffer is tagged with its slot and an 8-bit generation, so after 256 further commits of the slot a retransmission combines with a buffer written under another copy and reports it not erased.
     - high
     - Every commit clears the valid flag of each process tagged with the slot and the new generation, in both builds. The same commit marks each held process whose hold tag it names, and a marked process stays invalid at its release, because in Offload a job gives back its copy when decoding ends and keeps its process until the write-back response.
     - harq_gen_wrap (unit), harq_gen_wrap_offload and harq_gen_wrap_inline (256 commits between two transmissions of one process); harq_hold_commits_offload (256 commits while the write-back response is held), with the hold tag assertion of the HARQ lock checker.
   * - R18
     - Job acceptance is one combinational path from the descriptor or TUSER slot through the copy and count selects to the acceptance fire, the job queue write and the count updates; in Inline TUSER reaches TREADY.
     - medium
     - The profile manager answers from a registered lookup with a registered ready; no job is accepted in the cycle after a commit. The count saturation check, which cannot fire, is a bound checker assertion.
     - pm_ready_registered, pm_commit_race; refcount.sby.
   * - R19
     - Output writes and HARQ streams run one request at a time in the Offload sequencer and result path.
     - medium
     - Output writes no longer wait for their responses, up to four completion records are in flight (in order per ring, each after its own data's responses), and HARQ streams of different processes overlap, while a job on a held process waits for its release. The decoder core sets the pace, so the test-code figures at the Offload top hardly moved (3,319.2 cycles per codeword with a 200-cycle memory latency in throughput_testcode_offload of make test on this release, target 3,600). A software abort that arrives after a job's result has left the core is kept by sequence number in the result path and applied when the job's completion leaves the queue, so an abort while the output writes wait for their responses ends the job as ABORTED.
     - throughput_testcode_offload, throughput_testcode_lat500_offload, throughput_testcode_harq_offload; offload_slow_memory in make measure; abort_wb_data_offload and ring_late_aborts for the abort window.
   * - R20
     - Eight frames are in the core behind a slow GF(256) frame, one decoding beside it and the others finished and waiting for their outputs. The next job finds no free frame identifier, so one slot stays empty while the slow frame issues alone. A reused identifier could also take a slot on the mapped mark of its previous frame.
     - target miss
     - The mapped mark is per frame, reset, and cleared when a job is accepted. The wait for an identifier is not closed and is reported by the code-change count.
     - dec_core_eight_frames (nine test-code frames behind a GF(256) frame of n_m 32 that runs all ten iterations, so that later jobs reuse identifiers, checked edge by edge against the model, the ninth job is accepted at cycle 48,896 when the first output leaves, and the GF(256) frame issues alone from the eighth job's last edge at cycle 13,561 to the ninth job's first edge at 49,539. The testbench sends a job's LLRs only after the core accepts it, so its count of idle cycles with a slot empty charges the ninth job 100 cycles), with the frame-table checker asserting that an accepted frame starts unmapped.
   * - R21
     - A frame that holds only its channel pages is aborted by software or by its LLR stream while its C2V pages are requested, or before its channel grant. A release sent for that frame while a page is taken for it leaves the page owned by a finished frame, and six such pages keep the 27-page frame from ever staging. A release valid without a pending frame returns the pages of frame 0.
     - hang
     - The allocator withdraws the C2V group of an aborted frame that holds no slot, or of a frame whose pages are marked for return, and moves to the next frame. The frame table releases a frame's pages only in a cycle in which the allocator is not serving it, and the release valid and the frame it names come from the same masked pending vector. The aborted frame still stages to drain its input and leaves the ready queue without a slot. A frame aborted while it holds a slot keeps its C2V group, because the slot seals only after its staged layer has issued.
     - dec_core_stage_abort_channel places each abort on an event of the frame: a software abort 21 cycles after its C2V group starts to wait, an abort beat, a software abort in the cycle after its former is done, each while the group waits beside a 16-page and a 12-page frame, then the 27-page frame; and a 27-page frame aborted 21 cycles after it takes a slot unmapped. The test fails when an abort falls outside the C2V wait. dec_core_stage_abort_sweep_a and _b abort a 12-page frame that renews a slot unmapped at every cycle from its slot grant to the cycle after its mapped mark. The frames run once from reset to the grant, where the simulation process forks once per offset; each copy places its abort from the grant event and runs the frames to the end against the model, and the test fails when an offset of the window is not hit. The frame table checker asserts that no page is given to a frame while another frame holds it, that pages go back only from a finished frame, that a frame in a slot is mapped or has its C2V group in service, and that an aborted frame leaves its slot within 2,048 cycles. page_alloc.sby proves the allocator with the page return at four pages and four frames. The allocator checker asserts that free and owned pages add up to 32, that no page is taken for a frame after its group was dropped and that no release names the frame being served.
   * - R22
     - A reset arrives while a frame's channel messages are being written and part of its C2V group is mapped. The page table is not reset, so a frame left mapped or staged after the reset would read stale rows.
     - data corruption
     - Reset clears the free-page map, the allocator's group, count and pending table write, the mapped marks and every frame state. Each row that a requester reads is written after the reset because a frame stages only after its channel group is written and issues only after its C2V group is written.
     - dec_core_stage_reset (resets 5, 9, 14 and 22 cycles into a run, chosen from the allocator's rate of one page per cycle to fall in the first frame's channel takes, stage grant, C2V takes and mapped mark, which was not traced, and a reset 6,500 cycles into a run while the third frame writes its channel messages and its C2V group waits, each followed by the whole job list with the first job offered in the first cycle after reset), with checkers that a layer issues only for a mapped frame, that a frame is mapped holding all its pages and that every message access hits a page its frame owns.
   * - R23
     - The 27-page frame follows a 16-page and a 12-page frame that decode together, with a test-code frame behind it. It takes 4 of its 6 channel pages and waits, stages when one of the pair ends and maps when the other ends. The test-code frame cannot stage before then, so a slot stays empty while it stages.
     - target miss
     - None. Groups are served strictly in job order, which keeps the order and prevents a deadlock (serving the next channel group first would hold 33 pages). The pair is above 32 pages (R14) and its wait is reported.
     - dec_core_large_pair_wait (the case above after the earlier 27-page case, results checked in job order, the 27-page frame waits 50,592 cycles to stage), with the allocator checker asserting that no channel group is granted and no page is taken for another frame while a C2V group is served.
   * - R24
     - Every committed profile of column weight 2 has E = 2N - 1, so with the channel messages at word E.w they begin one word before a page boundary. A GF(256) frame of N = 512 at n_m = 32 then needs 5 channel pages, so behind a 16-page and a 12-page frame (4 free) it stages only after one of them finishes.
     - target miss
     - The channel messages are placed at the end of the frame's pages (channel base P.256 - N.w), so the channel group is ceil(N.w / 256) pages and the page count is unchanged.
     - dec_core_stage_abort_channel checks that the third 12-page frame stages before either frame of the pair ends (it stages at cycle 4,916 while the pair issues until cycle 55,834). In code_switch_random_inline a 12-page GF(256) frame behind a 16-page frame measures 0 idle cycles with a slot empty, where the earlier count gave 2,098 on one job of that sequence.
   * - R25
     - Two frames that fit together leave fewer free pages than the next frame's channel group, for example a 12-page and a 16-page frame followed by a 16-page frame, or the test code and the 27-page frame followed by a 12-page frame. The next frame stages only after one of the pair finishes, so its staging leaves a slot empty although it fits beside the other frame.
     - target miss
     - Open. A message memory of 40 pages would close it for pairs of up to 32 pages. Until then the case is a listed target miss with its figure.
     - code_switch_random_inline, where a 3-page frame behind two 16-page frames waits 479 idle cycles with a slot empty (known failure, held to a pinned ceiling of 495). In dec_core_large_pair_wait the 12-page frame behind the test code and the 27-page frame does not show the case, because the test-code frame ends first and the 12-page frame stages beside the 27-page frame.
   * - R26
     - A staged frame whose C2V pages come from the frame in its slot could no longer take the sealed slot, so its first layer would be fetched and staged only after the sealed frame had retired, returned its pages and the C2V group had been mapped (13 cycles).
     - target miss
     - The frame takes a free or sealed slot before it is mapped, and the scheduler fetches and stages its first layer but holds the issue until it is mapped.
     - dec_core_code_switch (0 idle cycles with a slot empty at every code change, and at most 20 idle cycles from the last edge of the frame that ended, against 38 before), with the scheduler checker asserting that a layer issues only for a mapped frame; code_switch_random_offload and code_switch_random_inline under the count of every idle cycle with a slot empty measure 0 at every change but the two listed under R25 and the known failures.
   * - R27
     - While the allocator maps a frame's C2V group, the staging queue already names the next frame, so an owner and page-table row written from the request port would belong to the wrong frame.
     - data corruption
     - In the C2V phase the owner, the table row and the index come from the frame registered at its stage grant.
     - dec_core_stage_abort_channel and dec_core_code_switch, with the allocator checker comparing each table write with the group being served and the page ownership checker comparing every message access with the page's owner.
   * - R28
     - The requirements name log and antilog tables for the GF permutation. A table multiply reads a log for every entry and an antilog for every product, 64 reads for one message at n_m = 32, in each of the 16 permutation stages that take a message per cycle.
     - medium
     - The permutation multiplies with a polynomial multiplier, the coefficient's powers of x formed once per message, and divides with the coefficient inverse. The log and antilog tables of the profile's polynomial are built by the former and give the inverses (Microarchitecture, Section 2.7). The reduction is one package function shared with the table build and spb_gf_mul.
     - gf_perm_exhaustive (every symbol against every nonzero coefficient for all 6 GF(64) and 16 GF(256) primitive polynomials, multiplies and divides mixed, against the model), gf_tables_all and gf_tables_backpressure (every inverse, RAMs without held read data), model_vs_galois.
   * - R29
     - The block takes the second job's whole input ahead of the former. In Inline its burst waits in the burst buffer while the former still stages the first frame. In Offload it is read as soon as the first frame's input has passed to the former, into the LLR read buffer. The former takes the second frame only after the first frame's input and stages it at its lanes' rate, which takes 573 cycles for the test code at n_m = 16, while the first frame issues alone with slot 1 empty.
     - target miss
     - Open. The code-change count charges the first job until its own first edge and the second job from then on, or from its input if that is later, so the second job's figure is its staging after that point and the 65 cycles from its slot entry to its first edge, less the cycles in which the first frame takes an edge. Staging the two frames side by side in the eight lanes would hold the first frame back until both are staged, and reading the last LLRs of each input only once the rest has left the read buffer (Offload) would start the count later. The array would take its first edges no sooner in either case, so neither was adopted. A trial of the second passed the count but moved both frames' first edges later, because every input then waits one memory latency at its end. A second former with its own input stream would have the second frame staged when the first enters its slot.
     - code_switch_behind_gf256_inline, where the second job's input is in at cycle 21,661, the GF(256) frame enters slot 0 at 22,647 and takes its first edge at 22,713, and the test-code frame enters slot 1 at 23,203 and takes its first edge at 23,268, so 395 of the 555 cycles charged to it have no edge. code_switch_behind_gf256_offload measures 420, with the second job's input in at cycle 22,955, 183 cycles after the GF(256) frame's first edge. Both are known failures, with code_switch_random_offload, code_switch_random_inline and code_switch_fragment_inline. In dec_core_code_switch_long, whose testbench offers the LLRs at the former's rate, the same change stages the test-code frame from cycle 1,092 to 1,665 behind a GF(256) frame staged at 1,121, takes its last LLR beat at 1,632 and measures 29 idle cycles with a slot empty.

2. Open Points
==============

A frame pair whose pages add up to more than 32 still cannot decode together. The
largest frame (27 pages) followed by a GF(256) frame of N = 512, column weight 4 and
n_m = 32 (20 pages) is such a pair. A frame stages on its channel pages and maps its C2V
pages later (R20 to R27), so the second frame of such a pair can stage beside the first
once its channel pages are free, but it issues its first layer only after the first
frame has returned its pages.

The core holds eight frames, and a frame returns its pages when it finishes decoding, so
finished frames that wait for their outputs behind a long GF(256) frame no longer hold
back the next job (dec_core_code_switch_long measures 24 idle cycles). The code-change
target is measured at the tops as Verification, Section 5.1 states, on streams of at
least four old-code frames with both slots busy (code_switch_field_* and
code_switch_code_*), and every change of those tests measures 0. The five older
code-change tests keep the stricter count of every idle cycle in which a decoding slot is
empty while a job whose input has been offered waits. Under that count every change of
the five tests measures 0 but two kinds. The second job of a sequence stages only after the
first, because one former stages one frame at a time, so its staging runs while slot 1
is empty (R29, 395 cycles in code_switch_behind_gf256_inline, 412 in
code_switch_behind_gf256_offload, 526 in code_switch_random_offload, 389 in
code_switch_random_inline and 2,301 in code_switch_fragment_inline). The decoder core
counts 29 cycles for the same change when its LLRs arrive at the former's rate
(dec_core_code_switch_long), so the difference is the time in which the block holds the
second job's whole input ahead of the former. A frame whose channel group does not fit
beside a pair that fits stages only after a frame of the pair ends (R25, 479 cycles in
code_switch_random_inline). The five tests are known failures with these figures, each
held to a pinned ceiling. A
second former, or a message memory of 40 pages for R25, was not designed.

Frames finish out of job order, so the free pages can be split into short runs. A frame
maps its pages through the page table and stages as soon as the free pages number at
least its page count. dec_core_fragment decodes a 6-page GF(256) frame for five
iterations, a 16-page frame beside it that converges in its first iteration, a 3-page
frame in the 16-page frame's slot and then a 22-page frame, which meets 23 free pages in
runs of 16 and 7 when the 16-page frame ends. The test takes the end of each frame from
the copy release at the core's port and counts the idle cycles at the check node array
from the cycle at which the free total covers the waiting frame to its first layer,
while fewer than two earlier frames issue layers. It measures 12 cycles (limit 64), and
code_switch_fragment_inline, the same case at the Inline top with six
iterations of the GF(256) frame, measures 0 for that frame under the count of Verification, Section 5
(11 under the earlier count). With contiguous page runs, before the page table, the two
tests measured 2,821 and 2,975 cycles and code_switch_random_offload 1,887.
