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
     - Open for pairs above 32 pages (Section 2): in dec_core_large_pair_wait a 16-page frame behind the 27-page frame waits 32,638 cycles to stage. dec_core_code_switch measures at most 38 idle cycles at a code change (limit 64), because a slot takes its next frame while the previous frame's last layers finish. At the tops, code_switch_random_offload and code_switch_random_inline change field, N and n_m at random. At every change between frames that fit together the new frame issues its first layer before the earlier frames have issued their last, so the array never idles with no frame issuing (limit 64).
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
     - Every commit clears the valid flag of each process tagged with the slot and the new generation, in both builds.
     - harq_gen_wrap (unit), harq_gen_wrap_offload and harq_gen_wrap_inline (256 commits between two transmissions of one process).
   * - R18
     - Job acceptance is one combinational path from the descriptor or TUSER slot through the copy and count selects to the acceptance fire, the job queue write and the count updates; in Inline TUSER reaches TREADY.
     - medium
     - The profile manager answers from a registered lookup with a registered ready; no job is accepted in the cycle after a commit. The count saturation check, which cannot fire, is a bound checker assertion.
     - pm_ready_registered, pm_commit_race; refcount.sby.
   * - R19
     - Output writes and HARQ streams run one request at a time in the Offload sequencer and result path.
     - medium
     - Measured and kept, because the decoder core sets the pace: back-to-back test-code jobs through the Offload top take 3,303 cycles per codeword with a 200-cycle memory latency (target 3,600). The HARQ lock wait path, which serialized streams never use, is removed.
     - offload_slow_memory.
   * - R20
     - The requirements name log and antilog tables for the GF permutation. A table multiply reads a log for every entry and an antilog for every product, 64 reads for one message at n_m = 32, in each of the 16 permutation stages that take a message per cycle.
     - medium
     - The permutation multiplies with a polynomial multiplier, the coefficient's powers of x formed once per message, and divides with the coefficient inverse. The log and antilog tables of the profile's polynomial are built by the former and give the inverses (Microarchitecture, Section 2.7). The reduction is one package function shared with the table build and spb_gf_mul.
     - gf_perm_exhaustive (every symbol against every nonzero coefficient for all 6 GF(64) and 16 GF(256) primitive polynomials, multiplies and divides mixed, against the model), gf_tables_all and gf_tables_backpressure (every inverse, RAMs without held read data), model_vs_galois.

2. Open Points
==============

A frame pair whose pages add up to more than 32 still cannot overlap. The largest frame
(27 pages) followed by a GF(256) frame of N = 512, column weight 4 and n_m = 32 (20 pages)
is such a pair, and the second frame stages only after the first frame has finished
decoding. Staging the next frame's channel messages separately from its C2V area would
close this, and is not designed yet.

The core holds eight frames, and a frame returns its pages when it finishes decoding, so
finished frames that wait for their outputs behind a long GF(256) frame no longer hold
back the next job (dec_core_code_switch_long measures 17 idle cycles). A job still waits
for pages when the frames decoding and staged before it fill the message memory, even
though it fits beside the frame it follows. The tops count idle at a code change only
while no frame is issuing layers, so a wait during which the other slot's frame still
issues is not counted against the limit. The code-change tests print such waits without
a limit: the cycles in which a job waits with a decoding slot empty while a frame it fits
beside issues alone, and the idle cycles at the array among them. A wait of this kind can
be for pages, for staging or for the job's input, and job 1, which stages behind job 0 as
the pipeline fills, is left out. In code_switch_random_offload 12 jobs wait 308 cycles in
all, 229 of them idle, and at most 51 idle cycles fall on one job. In
code_switch_random_inline 10 jobs wait 11,871 cycles, 9,824 of them idle, with at most
2,098 on one job.

Frames finish out of job order, so the free pages can be split into short runs. A frame
maps its pages through the page table and stages as soon as the free pages number at
least its page count. dec_core_fragment decodes a 6-page GF(256) frame for five
iterations, a 16-page frame beside it that converges in its first iteration, a 3-page
frame in the 16-page frame's slot and then a 22-page frame, which meets 23 free pages in
runs of 16 and 7 when the 16-page frame ends. The test takes the end of each frame from
the copy release at the core's port and counts the idle cycles at the check node array
from the cycle at which the free total covers the waiting frame to its first layer,
while fewer than two earlier frames issue layers. It measures 12 cycles (limit 64), and
code_switch_fragment_inline, the same case at the Inline top with six iterations of the
GF(256) frame, measures 11. With contiguous page runs, before the page table, the two
tests measured 2,821 and 2,975 cycles and code_switch_random_offload 1,887.
