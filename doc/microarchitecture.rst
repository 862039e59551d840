=========================================
Sprayberry-NBLDPC Microarchitecture
=========================================

The block runs on one clock. Every unit boundary is a valid/ready handshake, and whole
messages (``spb_msg_t``, 32 entries of symbol and cost plus the compensation value) cross
between decoder engines in one cycle. Unused entries above n_m are don't-care. The
package ``spb_pkg`` holds every size, field and type named here.

1. Units
========

The units of the two builds are listed below.

====  ==========================================  ===========  ======================================
No    Modules                                     Builds       Function
====  ==========================================  ===========  ======================================
1     spb_ctrl (spb_regs, spb_profile_mgr,        both         APB4 registers, slots, validation,
      spb_prof_ctl)                                            derived tables, reference counts,
                                                               jobs in flight
2     spb_ring_fe, spb_ring_cq, spb_offload_io,   Offload      Rings, job acceptance, completion
      spb_offload_seq (spb_offload_queue,                      order, routing of encode and decode
      spb_offload_stream, spb_offload_abort),                  jobs
      spb_offload_cpl, spb_job_router
2     spb_burst_fe, spb_burst_buf, spb_inline_io  Inline       Burst parser, job acceptance, output
      spb_inline_seq, spb_out_packet                           packets
3     spb_dma, spb_dma_rd_chan, spb_dma_wr_chan   Offload      AXI4 manager
4     spb_rate_rec, spb_harq_ctl, spb_harq_mem    both         Depuncturing, HARQ combining, locks
5     spb_sym_former, spb_former_lane,            both         Channel messages, GF tables of a
      spb_gf_tables                                            frame
6     spb_gf_perm, spb_gf_mul                     both         Multiply and divide entry symbols
7     spb_cn_array, spb_fb_unit, spb_ecn          both         Check node array
8     spb_vn_unit, spb_vn_engine, spb_vn_chain,   both         Variable node steps
      spb_vn_merge
9     spb_layer_sched, spb_msg_mem,               both         Layered schedule, message memory
      spb_frame_table, spb_page_alloc,
      spb_edge_fetch, spb_layer_issue,
      spb_layer_retire, spb_layer_admit,
      spb_c2v_write, spb_former_write,
      spb_dec_hold, spb_dec_buf
10    spb_decision, spb_decision_queue,           both         Decisions, row results, packing
      spb_syndrome, spb_output
11    spb_encoder                                 Offload      Encoder
====  ==========================================  ===========  ======================================

``spb_dec_core`` holds units 5 to 10. ``spb_ram`` and ``spb_ram_1r1w`` wrap every RAM and
``spb_rst_sync`` the reset synchronizer.

A unit past 40,000 cells is laid out through its sub-units, and logic between them is
not laid out. The logic that lay between the sub-units of five such units is held in the
leaf modules below, each of which is synthesized and laid out as a unit of its own.

==================  ===============================  ========================================
Module              Instances                        Function
==================  ===============================  ========================================
spb_former_collect  spb_sym_former                   Frame start, inverse walk, lane select,
                                                     message arbiter and queue, done reports
spb_lane_links      spb_dec_core, one per lane       Frame setting lookups, decision queue
                                                     handshake, forks
spb_fb_writeback    spb_fb_unit                      Input take, engine select, write-back,
                                                     head row addresses
spb_slot_control    spb_layer_sched, one per slot    Slot state machine, frame lookup, result
                                                     matching
spb_ecn_turn        spb_ecn                          Input and output turns, result select
==================  ===============================  ========================================

2. Decoder Core
===============

2.1 Frames
----------

Up to eight frames are in the core at once, each with a frame identifier (0 to 7): one
staging in the former, two decoding, and the others finished and waiting for their
results to leave. A frame holds the job record, the header of its profile copy, its
message pages and its decision buffer.

A frame keeps its identifier from the acceptance of its job until its result and
information bits have left the output stage. Results leave in job order, so a frame
that finishes behind a longer frame keeps its identifier while it waits. Its pages go
back as soon as it finishes decoding, because the output stage reads the decision
buffer and no message of a finished frame is read again. Behind one long frame (a
GF(256) frame of N = 512 running ten iterations, for example), the next jobs therefore
stage and decode while up to five finished frames wait for their outputs.

The message memory has 8 banks of 1,024 words of 256 bits, 8,192 words in all, in 32
pages of 256 words. Word address bits 2:0 select the bank. A frame needs (N + E).w words,
with w = 1 for n_m up to 16 and w = 2 above, rounded up to whole pages, and its pages
can lie anywhere in the memory. Every requester addresses the frame's own message space
with the 16-bit address below. The C2V message of edge e starts at word e.w of this
space. The channel messages fill the end of the frame's pages, so the channel message of
column v starts at word P.256 - (N - v).w, where P is the frame's page count. The gap of
fewer than 256 words between the last C2V message and the first channel message is
never addressed. Word 0 of a message holds
entries 0 to 15 and the compensation value, word 1 entries 16 to 31.

The fields of a message address are listed below.

==========  ==================  ==========================================
Bits        Field               Use
==========  ==================  ==========================================
15:13       frame               row of the page table
12:8        page of the frame   entry of the page table
7:3         word of the page    row within the physical page
2:0         word of the page    bank
==========  ==================  ==========================================

================  =============  =======================================
Bits of a word    Word 0         Word 1
================  =============  =======================================
239:0             entries 0-15   entries 16-31, entry k at 15.(k-16)
246:240           compensation   compensation (copy)
255:247           zero           zero
================  =============  =======================================

Entry k of word 0 occupies bits 15.k + 14 to 15.k, symbol in the upper 8 bits.

The largest frame, GF(64) with N = 682, E = 2,728 and n_m = 32, takes 27 pages. The test
code takes 3 pages, so many of its frames fit.

The message memory translates the page of the frame into a physical page through a
page table of 8 frames by 32 entries of 5 bits, at the input queue of every requester
(Section 4.1). The bank bits lie below the page, so translation leaves the bank
unchanged, and a queued request keeps its physical page even if the table changes
behind it.

The pages of a frame form two groups. The channel group holds the last N.w / 256 pages
(rounded up) of the frame and every channel message. The C2V group holds the pages below
it and is empty when the frame has no more pages than its channel group. The page on
which the channel messages begin belongs to the channel group even though its lower
words can hold C2V messages, so the two groups together take exactly the pages of the
frame. The size of the channel group depends on N and w only. The former writes only
channel messages, and only a frame whose first layer has issued reads or writes C2V
messages. A frame therefore stages once its channel group is mapped and issues its first
layer once its C2V group is mapped as well.

The groups of the profiles that set the memory size are listed below. The test code has
w = 1 and every other profile w = 2. The weight-2 profiles end in a parity column of
weight 1, so E = 2N - 1.

==========================================  =====  =======  =============  =========
Profile                                     E      Pages    Channel group  C2V group
==========================================  =====  =======  =============  =========
Test code, GF(64), N = 256, n_m = 16        511    3        1 (page 2)     2
GF(256), N = 512, n_m = 32, weight 2        1,023  12       4 (8 to 11)    8
GF(64), N = 682, n_m = 24, weight 2         1,363  16       6 (10 to 15)   10
GF(256), N = 512, n_m = 32, weight 4        2,048  20       4 (16 to 19)   16
GF(64), N = 682, n_m = 32, weight 4         2,728  27       6 (21 to 26)   21
==========================================  =====  =======  =============  =========

The page allocator (``spb_page_alloc``) keeps a free-page map and the owning frame of
every page. It serves one group at a time in job order, the channel group of a frame
and then its C2V group, before the channel group of the next frame. For the group it
serves it takes the lowest free page, one page per cycle, writes it into the page table
at the next page index of the group, and keeps the pages it holds while it waits for
more. The frame can stage in the second cycle after it has taken the last page of its
channel group, once the table write of that page has landed. The allocator moves to the
C2V group when the former takes the frame, and marks the frame mapped in the second
cycle after the last page of that group. A frame with an empty C2V group is mapped when
it stages. A staged frame takes a decoding slot, free or sealed, whether or not it is
mapped. Its edge words are fetched and its first layer is staged in the lane queues, but
the layer is issued only once the frame is mapped, so the fetch and staging of that
layer overlap the wait for pages.

The allocator and the frame table exchange the signals below. Every other unit keeps
its ports, because the message addresses do not change.

==================  =========  ==========================================================
Signal              Direction  Use
==================  =========  ==========================================================
req_first           to alloc   First page of the channel group, the page count less the
                               channel pages
req_pages           to alloc   Pages of the frame, the end of the channel group
grant_valid/take    both       Channel group mapped, former takes the frame
c2v_busy            to table   C2V group in service, with its frame in c2v_frame
c2v_drop            to alloc   Withdraws the C2V group of an aborted or returning frame
c2v_done            to table   C2V group mapped, sets the frame's mapped mark
==================  =========  ==========================================================

No group is passed over, and every group is served. While a group waits no page is
free, because the allocator takes each free page for it at once, so a later group could
not be served in its place. The frames ahead of the waiting one in job order finish
decoding without it and return their pages, and no frame needs more than 27 pages. Apart
from aborted frames waiting to return their pages, at most one frame holds part of a
group.

Each frame identifier steps through the states below in the frame table. The mapped
mark is kept beside the state, because the C2V group is served from the stage grant on
while the frame is formed, staged or decoding.

================  ==============================================================
State             Frame
================  ==============================================================
FRAME_FREE        Holds no job
FRAME_CHAN_WAIT   Accepted, waits in the staging order for its channel group
FRAME_FORMING     Taken by the former
FRAME_STAGED      Formed, waits for a decoding slot
FRAME_DECODE      Holds a decoding slot
FRAME_DONE        Result fixed, pages and copy reference going back
================  ==============================================================

A frame returns its pages when it finishes decoding or is aborted before it decodes.
The page return (``spb_page_return``) holds the frames still to return their pages.
Every page whose owner is that frame goes back to the map in one cycle, frames one per
cycle and in any order. The allocator withdraws the C2V group of a frame as soon as the
frame is aborted or its pages are marked for return, and moves to the channel group of
the next frame. The frame table sends the return of a frame's pages only in a cycle in
which the allocator is not serving that frame, so a page taken in the last cycle of the
group is in the owner map when the owners are compared. The release valid and the frame
it names come from the same pending vector with that frame masked out. An aborted frame
that holds only its channel group still stages, so that its input is taken to the end,
and then leaves the ready queue without a slot, as every aborted frame does. A frame
aborted while it holds a slot keeps its C2V group in service, because the slot seals
only after the layer it has staged has issued.

Reset clears the free-page map, the allocator's group and count, the mapped marks and
every frame state, so staging begins again with all 32 pages free. The page table is not
reset. Every entry that a requester reads is written after the reset, because a frame
stages only after its channel group is written and decodes only after its C2V group is
written.

The table below gives, for two frames decoding together, how a next frame of each
profile proceeds. A next frame "maps" when both of its groups fit into the free pages,
so it takes a slot as soon as one is free. It "stages" when only its channel group fits,
so it stages beside the pair and maps once a frame of the pair has returned enough
pages. It "waits" when its channel group does not fit, so it stages only after a frame
of the pair has finished decoding. The table assumes that no other frame holds pages. A
staged frame waiting for a slot holds all the pages it has mapped, so in a stream of
jobs the next frame can find fewer pages free than the table gives.

===================  =====  ====  =========  ========  ========  ========  ========
Frames decoding      Pages  Free  Test code  12 pages  16 pages  20 pages  27 pages
===================  =====  ====  =========  ========  ========  ========  ========
Test code, test      6      26    maps       maps      maps      maps      stages
Test code, 12        15     17    maps       maps      maps      stages    stages
Test code, 16        19     13    maps       maps      stages    stages    stages
Test code, 20        23     9     maps       stages    stages    stages    stages
Test code, 27        30     2     stages     waits     waits     waits     waits
12, 12               24     8     maps       stages    stages    stages    stages
12, 16               28     4     maps       stages    waits     stages    waits
12, 20               32     0     waits      waits     waits     waits     waits
16, 16               32     0     waits      waits     waits     waits     waits
===================  =====  ====  =========  ========  ========  ========  ========

The pairs 16 and 20, 12 and 27, 16 and 27, 20 and 20, 20 and 27, and 27 and 27 exceed
32 pages and never decode together (Design Review, R14). Every other pair of these
profiles fits. A frame that stages beside a pair can still need pages from both frames
of the pair, for example the 27-page frame beside a test-code frame and a 12-page frame,
which maps only after the 12-page frame has finished. Where the cell is "waits" although
the next frame fits beside one frame of the pair (12 and 16 followed by 16, the test code
and 27 followed by any frame but the test code, and the 32-page pairs followed by a
frame that fits beside one of them), its staging runs while a slot is empty (Design
Review, R25).

2.2 Staging
-----------

When a job reaches the core, the scheduler allocates a frame identifier, maps the
frame's channel group (Section 2.1) and starts the former, while the C2V group is mapped
in the background. The former
builds the log and antilog tables of the frame's polynomial in q - 1 cycles while it
already takes the combined LLR stream, then sends the frame's inverse table as
(a, inverse) pairs in ascending order of a. It turns the LLR stream into channel
messages at eight symbols in parallel, one symbol per lane every n_m + 1 cycles. A shared front end computes the
hard bits, the half costs and the sorted half lists of one half symbol per cycle, so
it delivers a symbol every two cycles, which is about the rate at which the lanes take
them at n_m = 16. Each lane runs the pop-push sorter. It writes each channel message to
the message memory and entry 0's symbol to the frame's decision buffer as the initial
decision. A staged frame enters a decoding slot as soon as a slot is free or sealed
(Section 2.4) and issues its first layer once it is mapped.

In the Offload build the job router holds every decode job in a register before the
core takes it, so the page count that the frame table derives from the header starts
from a flop and not from the I/O block's queue. A software abort that meets the job in
this register is repeated to the core beside the job, and the job's stream is held
back until the core has the job.

2.3 Layer pipeline
------------------

For every layer the scheduler fetches the layer's edge words, assigns row i of the layer
to lane i, and stages each edge of a row in the lane's queue with an ``spb_edge_tag_t``
that carries the frame, layer, iteration, lane, position in the row, edge index, column,
coefficient and coefficient inverse, together with the message addresses. Per edge a
lane reads the channel message of the column and the C2V messages of the siblings that
exist (Decoding Algorithm, Section 4.1), which the fetch finds by walking the links in
the edge table.

A staged layer waits at the queue heads until it is issued (Section 2.4). Staging runs
at one edge per cycle while earlier layers are in the lanes, so an issued layer reaches
all eight lanes at once and its rows are read in parallel. Each lane then has the
following stages:

1. VN unit: U(c, v) from the channel message and up to three sibling messages.
2. GF permutation: symbols of U multiplied by h(c, v). U itself waits in the lane's
   decision queue (32 messages in a one-read one-write RAM, two output registers).
3. FB unit: a row of degree dc in, dc C2V messages out (check domain), in edge order.
4. GF permutation: symbols divided by h(c, v).
5. Decision: the decision symbol from U and the new C2V message, the C2V write to the
   message memory, and the row syndrome.

Row results and decisions are held per layer and applied in layer order when the layer
retires (Section 2.4).

The lanes take one layer at a time. A layer of either slot is issued only when every
edge issued before it has been taken from its lane queue, and no sooner than
n_m + n_m/4 cycles (rounded down) after the previous issue. A row of up to four edges
holds the four VN engines of its lane for n_m cycles, and the FB unit takes a row of
degree 4 every n_m cycles, so the gap keeps both below full load and an issued layer
does not wait behind the one before it. The slots take turns when both have a layer
ready. A layer is issued whole, unless a row longer than the free space of its lane
queue stops the staging.

The latency of a layer runs from its issue to the last of its results (C2V writes,
decisions and row results). It was planned at under 128 cycles for the test code as a
budget toward the throughput target of 3,600 cycles per codeword, which is measured at
both tops. The figures below were measured by make test (dec_core_layer_latency) in the
decoder core with two test-code frames decoding at once, every frame running all ten
iterations.

=====================================  ==========
Measure                                Cycles
=====================================  ==========
Layer latency, average                 134.5
Layer latency, maximum                 156
Codeword interval, average             3,314.9
=====================================  ==========

The same run with the plusarg times=1, which the test list does not set, also reports
that the VN inputs of a layer arrive over 17.5 cycles on average, because the eight
lanes contend for the banks of the message memory. An edge takes 92.0 cycles from its
VN input to its C2V message, and the last C2V message of a layer follows its first VN
input by 111.5 cycles. The shares of the VN step, the FB unit, the permutations and the
decision within these figures are not measured.

Each lane's C2V write passes a two-entry queue in ``spb_c2v_write`` before the message
memory port, so that no path runs from the lane inputs to the memory.

2.4 Hazards and retirement
--------------------------

Layers of one frame are numbered by a global sequence g = iteration.L + layer. Layer g
is staged only when layer g - 8 has retired and layer g - 1 has been issued, so each
slot holds at most one staged layer. Layer g issues only when every layer up to g - 4
has all its results in (C2V writes, decisions and row results) and every layer g - d
(d = 1 to 4) named in its hazard mask has finished its C2V writes. No lane reads a
message for a layer before it issues. At most four layers of a frame therefore
wait for results, and eight hold slots keep decisions until retirement. A layer
retires in order once all its rows are done. At retirement its decisions are compared
with the frame's decision buffer and written into it, and its row results update the
frame's consecutive-row counter. The output stage reads the decision buffer rather than
the message memory (Section 4).

A layer issued after the converging layer, or a layer of an aborted frame, is squashed.
Its decisions and row results are dropped at retirement. Its C2V writes still land, but
only in the frame's own pages, which are never read again, and the frame leaves its
decoding slot only when none of its writes is pending. Holding the writes instead would
need a buffer of up to 96 messages per layer. A layer already staged when the frame
stops is still issued and squashed, because its edges are in the lane queues.

A slot is sealed when its frame has no layer left to issue, either because the edge
fetch has delivered the last layer of the last iteration or because the frame has
stopped and its staged layer has been issued. The frame table can then place the next
staged frame in the sealed slot, and the new frame is fetched, staged and issued while
the sealed frame's last layers finish. The sequence g runs on across the frames of a
slot, so a new frame's first layer takes the hold slot after the sealed frame's last
one, and the staging, issue and retirement rules above apply unchanged. Mask bits that
reach back past a frame's first layer are ignored, because two frames share no
messages. Retirement stops at the new frame's first layer until the sealed frame has
retired its last layer. The sealed frame then leaves the slot with its status and
iteration count, and the retirement state is reloaded for the new frame. A slot holds at
most one sealed frame, and if no frame is waiting, the slot is freed when the sealed
frame ends. An abort that arrives after the seal does not squash the sealed frame's
remaining layers, but the result still reports the abort.

On the LLR stream, llr_abort and llr_cause are valid only on the last beat.

2.5 Engine interfaces
---------------------

The leaf engines have these interfaces. All are valid/ready handshakes, with ``cfg`` an
``spb_engine_cfg_t``.

==============  ====================================================  =======================================
Module          Input                                                 Output
==============  ====================================================  =======================================
spb_ecn         a, b (spb_msg_t), cfg, tag                            msg, tag (acceptance order)
spb_fb_unit     one V2C message per cycle: msg, cfg, edge tag;        one C2V message per cycle: msg, edge
                tag.pos_last ends the row                             tag, in edge order of the row
spb_cn_array    eight FB unit inputs                                  eight FB unit outputs
spb_vn_engine   a, b (spb_msg_t), cfg, tag                            msg, tag (acceptance order)
spb_vn_unit     channel message, three sibling messages, sibling      U (spb_msg_t), edge tag
                count 0 to 3, cfg, edge tag
spb_gf_perm     msg, coefficient, multiply or divide, gf256, poly     msg
spb_decision    U, C2V (column domain), cfg, edge tag                 decision symbol, edge tag
spb_syndrome    decision, coefficient, edge tag, poly                 row result: satisfied, lane, layer
==============  ====================================================  =======================================

Each check engine holds two sorter contexts that take alternate steps, so an engine
accepts a step every n_m cycles for any budget up to 2.n_m. A VN engine takes two
candidates per cycle and completes a step within n_m cycles.

Both the VN engine and the decision look up each A or U entry among all entries of the
other message. The symbol compare is registered, and the cost of the matching entry is
selected in the next cycle, so no path runs from the compare into a wide OR or into the
shifting context. The decision copies the 32 C2V costs beside the match bits, because the
next edge can load its context while the last group of eight U entries is still being
selected. The VN engine reads the B costs from its context instead. B moves during the A
entries only in the pair that holds the last A entry and the first B entry (odd n_m),
by one entry, so the match bits of that pair are moved down by one, and the B entry of
that pair drops on a match with the A entry beside it. The match bits also reach the
listed flags of B one pair late, which is still before any B entry that they mark is
taken. The decision returns a symbol 9 cycles after its edge is accepted at n_m = 8
and 12 cycles at n_m = 32 (make test, decision_nm8_gf64 and decision_nm32_gf64), and a
VN step returns its result 15 cycles after acceptance at n_m = 8 and 39 cycles at
n_m = 32 (vn_engine_nm8_gf64 and vn_engine_nm32_gf64).

In the VN unit, each engine has its own step chain (``spb_vn_chain``), which holds the
remaining siblings of a weight-3 or weight-4 column and feeds the engine's result back
with the next one. ``spb_vn_merge`` keeps the order of the edges, holds the channel
message of a weight-1 column and registers the output. The lane's decision queue is
``spb_decision_queue``, an ``spb_core_ram_fifo`` of 32 messages.

2.6 Forward-backward unit
-------------------------

The FB unit of a lane (``spb_fb_unit``) holds up to eight rows and 32 edge tags in
flight. Its row records (``spb_fb_rows``) keep the degree, settings, schedule position
and done marks of each row in arrival order. The step scheduler (``spb_fb_pick``) runs
the steps of Decoding Algorithm, Section 5.3, on six check engines in the order of the
constant schedule table (``spb_fb_sched_rom``). It picks at most one step per cycle, the
oldest ready row first, and a row never issues to an engine before every older row has
issued all its steps there. The output stage (``spb_fb_out``) returns the outputs of the
oldest row in edge order, and the row retires with the read of its last output.

Every edge in flight holds one slot of the message store (``spb_fb_store``). Slots are
taken from a ring of 32 in arrival order, so the edges of a row hold consecutive slots,
and the row record keeps the slot of its first edge. A row gives its slots back when it
retires, and an edge is taken only when a slot is free. The messages of index k of a row
(U_k, F_k, B_k and V_k) are held at the slot of edge k, so the slot of a message is the
first slot of its row plus its index.

A slot holds a low word (entries 0 to 15 and the compensation cost) and a high word
(entries 16 to 31) in each bank, and every bank is an ``spb_ram_1r1w`` of 64 words of
247 bits. Up to n_m = 16 only low words are used, and read data has zero high entries.
The store is split into banks because each of them needs its own port in the same cycle,
as listed below. A step reads its A and B operands together while the output reads V,
and an input and a result are written in the same cycle.

======  ===========================  ===========================  ==========================
Bank    Up to n_m = 16               Above n_m = 16               Read by
======  ===========================  ===========================  ==========================
A0      U low                        U low, F high                A operand
A1      F low                        F low, U high                A operand
B0      U low                        U low, B high                B operand, output of
                                                                  degree 2
B1      B low                        B low, U high                B operand, output of
                                                                  degree 2
V       V low                        V low and high               Output
======  ===========================  ===========================  ==========================

U is held on both sides because a step can take both operands from U. F holds F_1 to
F_(dc-3) and B holds B_2 to B_(dc-2). F_(dc-2) and B_1 are written to the V bank as
V_(dc-1) and V_0, because only the output reads them. Above n_m = 16 the two words of a
U, F or B message lie in different banks of a pair, so an operand is read and every
message but V is written in one cycle. An input waits while an F or B result is written
above n_m = 16, and an input above n_m = 16 waits while any F or B result is written,
because both would write the same bank. A V message above n_m = 16 is written and read
over two cycles, low word first, and no result is taken and no output read is started
in the cycle of its high word. A row of degree 2 has no steps, and its outputs are read
from the B side in cycles when no B operand read takes the banks they need.

A step passes the stages below. None of them stalls, so a step is picked only when its
engine reports that a step presented three cycles later will be taken
(``in_ready_ahead``) and no other step is on its way to that engine. The check engines
load their sorter contexts straight from the operand stage and hold no input register
of their own.

=====  ================  ===========================================================
Cycle  Stage             Action
=====  ================  ===========================================================
t      Pick              Oldest ready row with a free engine
t+1    Selection         Operand addresses to the A and B banks
t+2    Read              Read data from the banks
t+3    Operand           Read data registered, sorter context loaded
=====  ================  ===========================================================

Results are taken one per cycle, lowest engine first, registered and written to the
store in the next cycle. The done mark of a message is set when the result is taken,
a cycle before the write, and an operand read, made a cycle after the pick, always
follows the write. An output is read when its done mark is set, its word
is not being written in the same cycle and the two-entry output queue has room for the
data once the read is complete. The edge tags are held in arrival order in an
``spb_ram_1r1w`` of 32 words.

2.7 GF arithmetic
-----------------

The GF permutation (``spb_gf_perm``) multiplies all n_m entry symbols of a message by
the edge coefficient h(c, v) in one pass, and divides by multiplying with the
coefficient inverse that the edge tag carries. It uses a polynomial multiplier and not
the log and antilog tables that the requirements name. A table multiply needs a log
read for every entry and an antilog read for every product, 64 reads for one message
at n_m = 32, and each of the 16 permutation stages (a multiply and a divide in every
lane) takes a message per cycle. The tables would have to be copied many times over
or the stages slowed to one message in 32 cycles. The multiplier forms the
coefficient times x^0 to x^7 once per message, so every entry product is an AND-XOR
of eight symbols.

The log and antilog tables are still built from the profile's polynomial, by
``spb_gf_tables`` in the former, and are used only for inverses. The former sends the
inverse of every symbol once per frame into the frame's inverse table (Section 4), and
the issue stage looks up each edge's coefficient inverse there. The reduction by the
polynomial is one function in ``spb_pkg`` (``spb_gf_times_x``, with ``spb_gf_multiply``
built on it), shared by the permutation, the table build and ``spb_gf_mul`` of the
syndrome and the encoder.

3. Profile Manager
==================

Each copy's edge table is one RAM of 384 words of 256 bits, eight entries per word (edge
e in word e / 8, bits 32.(e mod 8) + 31 to 32.(e mod 8)). Words 344 to 349 hold the
derived column weights (two bits per column, weight minus one, 128 columns per word) and
words 352 to 359 the hazard masks (four bits per layer, bit d - 1 for distance d, 64
layers per word). The header and state of each copy are held in registers. The column
records, pivot marks and column links of the validator are described below and listed in
Section 4.

The slot registers, the copy headers and states, acceptance, the reference counts, the
EDGE_DATA access and the events are in ``spb_prof_ctl``. ``spb_profile_mgr`` holds it
beside the validator, the validation queue and the edge tables.

The profile manager offers:

* an acceptance port: a job names a slot and holds it. The active copy, its generation,
  header and state are looked up into registers, and ready, itself a register, follows one
  cycle later. The handshake cycle increments the copy's count. No job is accepted in the
  cycle after a commit, so the lookup matches the slot state at acceptance,
* release ports, each decrementing one copy's count per cycle,
* edge-table read ports for the scheduler and the encoder: a request names a copy and a
  word address and returns the word two cycles after the handshake, in order.

Acceptance and COMMIT are evaluated in one always block, so the serialization of
Section 2.4 of the interface specification holds by construction. The reference counts
have no saturation check, because the job side holds at most 64 jobs; a bound checker
asserts that no job is accepted at the largest count. Every commit also sends its slot
and new generation to the HARQ process tags (Interface Specification, Section 5.3).

One validator serves all slots, in request order. It checks the header and steps the
field polynomial through its powers, then scans the edge table at one edge per cycle and
goes on through four further layers, so the masks of the first layers are computed
against the last ones. Finally it writes the column weight and mask words and walks the
table backwards to fill in the column links. The per-column state of the scan is held in
a column record RAM, read in the cycle an edge arrives and written two cycles later. A
record holds the column's last layer, the four layers before it in which the column has
an edge, and its weight. The two writes not yet visible to a read are forwarded from
registers. Before the scan, the records below N and the pivot marks are cleared at one
address per cycle, alongside the polynomial check, so a GF(64) profile waits about
N - 63 cycles for the scan. The weight words are read back from the records in column
order, which takes 768 cycles. The column link walk tells a column already met from the
link field, which the scan sets to zero at the column's first edge.

4. Memories
===========

Every RAM is an ``spb_ram`` instance (one port) or an ``spb_ram_1r1w`` instance (one read
and one write port). Neither has a write mask. Read data is registered and appears one
cycle after the request, and every consumer registers it in that cycle, so no unit
depends on a macro holding its output. A read of the address written in the same cycle
is undefined and never happens. Arrays above 4,096 bits correspond to ASAP7 fakeram
(one port) or fakeregfile (1R1W) macros, and smaller arrays are built from registers.
The macro simulation models return unknown read data after every cycle without a read,
so the wrappers hold read data between reads only where they are built from registers.

The memories of the two builds are listed below. A memory is split into banks only
where the banks are accessed in the same cycle.

=====================  ==========================================  ===========================
Memory                 Organization                                Macros
=====================  ==========================================  ===========================
Message memory         8 banks x 1,024 words x 256 bits            32 x fakeram7_256x256
Message page table     8 frames x 32 entries x 5 bits              registers
Read responses         8 readers x 8 words x 256 bits              registers
Profile edge tables    16 copies x 384 words x 256 bits            16 x 2 x fakeram7_256x256
Inline HARQ buffers    16 processes x 4,096 LLRs x 8 bits          8 x fakeram7_256x256
Decision hold          8 lanes x 256 words x 18 bits, 1R1W         16 x fakeregfile_128x64
Decision buffers       8 frames x 128 words x 64 bits, 1R1W        8 x fakeregfile_128x64
Inverse tables         2 slots x 256 words x 64 bits, 1R1W         4 x fakeregfile_128x64
Lane queues            2 slots x 8 lanes x 8 words x 143 bits,     registers
                       1R1W
Column weights         2 slots x 6 words x 256 bits, 1R1W          registers
Column records         682 columns x 19 bits, 1R1W                 6 x fakeregfile_128x64
Pivot marks            512 rows x 1 bit, 1R1W                      registers
Column links           682 columns x 24 bits                       3 x fakeram7_256x32
Decision queues        8 lanes x 32 messages x 487 bits, 1R1W      8 x 8 x fakeregfile_64x64
DMA LLR read buffer    128 beats x 129 bits, 1R1W                  3 x fakeregfile_128x64
DMA HARQ read buffer   64 beats x 129 bits, 1R1W                   3 x fakeregfile_64x64
DMA write buffer       34 beats x 128 bits, 1R1W                   2 x fakeregfile_64x64
FB message stores      8 lanes x 5 banks x 64 words x 247 bits     160 x fakeregfile_64x64
=====================  ==========================================  ===========================

The banks have these reasons. Every lane hands in a decision in the same cycle, so the
decision hold has one memory per lane, shared by the two slots. A frame belongs to the
former, one slot or the output stage at a time, and all four work in the same cycle, so
the decision buffer has one RAM per frame. The inverse tables of all frames share one
RAM with the frame in the address, and each slot reads its own copy because both slots
look up an inverse in the same cycle. All 17 requesters of the message memory translate
their pages in the same cycle, so the page table stays in registers with one select per
requester. Every reader of the message memory takes a response in the same cycle, so
each has its own response FIFO. Every lane can pop its own queue in the same cycle. The two slots can decode frames of
different profiles, so each keeps the column weights of its own frame.

A decision buffer word holds eight consecutive columns, the group that the output stage
reads. The former and the retirement walk write single columns, and the RAMs have no
write mask, so a column write reads its word and writes it back merged one cycle later.
The walk reads the word of one column while it writes back the word of the previous
column on the other port. A word read in the cycle its merged contents are written comes
back stale, so the merged word is taken from a register instead. An inverse table word
holds eight inverses. The former sends them in ascending order, so it collects them and
writes a word when its last inverse arrives.

The hazard masks are not copied. The edge fetch reads the mask word of each layer from
the edge table, a few layers ahead of the layer's first edge.

The message memory holds 8,192 words of 256 bits (2.1 Mbit), against about 1.3 Mbit in
the statement of work. It is kept at this size because one frame of the largest profile
within the limits (GF(64), N = 682, column weight 4, n_m = 32) needs
(682 + 2,728) x 2 = 6,820 words (1.75 Mbit) on its own, and a frame of the test code
must still be able to stage beside two large frames of 4,092 and 3,072 words.

4.1 Message Memory
------------------

The message memory (``spb_msg_mem``) serves 17 requesters: the read port and the C2V
write port of each of the eight lanes, and the channel write port of the former. A
request is translated and placed in a two-entry input queue of its requester, and only
the queue head competes for its bank. Each bank grants one head per cycle, round robin
over the requesters, and the granted request is placed in the bank's access register,
which drives the RAM in the next cycle. A write is done in the cycle of its grant. A
read word leaves the RAM in the cycle after the access and is taken into the reader's
response FIFO in that cycle.

The stages of a read are listed below, with the cycle of each relative to the
acceptance of the request when its bank is free.

=====================================  =======  ====================================
Stage                                  Cycle    Register
=====================================  =======  ====================================
Acceptance and translation             0        input queue (2 entries)
Grant                                  1        access register of the bank
RAM access                             2        RAM output
Response FIFO push                     3        response FIFO (8 words)
Response valid                         4
=====================================  =======  ====================================

Every read therefore returns exactly two cycles after its grant. A requester has one
queue head, and the head targets one bank, so a reader is granted at most once per
cycle and in the order of its requests. The access register is replaced every cycle and
never waits. Responses of a reader thus come back in request order at a fixed latency
from the grant, and a bank conflict only delays the grant while the request waits at
the queue head. Each reader carries the bank of its grant along for two cycles and
takes the word of that bank into its FIFO, so no response is reordered. A reader
accepts a request only while fewer than eight of its reads lie between acceptance and
delivery. The FIFO of eight words therefore has room for every response when the lane
holds its responses back (``rd_rsp_ready`` low).

The lanes address only the frame of each decoding slot and the sealed frame that a
slot may still drain (Section 2.4). Before their queues, the lanes translate through
four rows of the page table, the rows of these four frames, and each takes its page
from the row whose frame matches its address. Two rows of the same frame hold the same
pages, so every matching row is taken without a priority. A lane request for any other
frame would be translated wrongly, and the message memory checker fails on one. The
former writes the frame being staged, which is in no slot, so it translates through
the whole table.

5. Encoder
==========

The encoder of the Offload build takes one job at a time. It takes the information bits,
scans the copy's edge table once in stored order, solves the parity columns in column
order and then streams the codeword. A job whose copy is bad or not encodable takes no
information beats and reads no edge table. It releases its copy at once and completes
as BAD_PROFILE without a codeword.

5.1 Streams
-----------

Information bits and the codeword move in 128-bit beats, the AXI data width. Stream bit
b is bit b mod 128 of beat b / 128, and stream bit j.m + i is bit i of symbol j. Bits
past K.m in the last information beat are ignored. Bits past (N - P(RV)).m in the last
codeword beat are zero, and the beat carries the last flag.

5.2 Arithmetic
--------------

Let pi(r) be the pivot column of row r and p(j) the pivot row of parity column j. The
scan pass leaves each row with the accumulator

  acc(r) = h(r, pi(r))^-1 . (sum over the information edges of r of h(r, v).c(v))

and each parity edge (r, j) with j other than pi(r) with the scaled coefficient
g(r, j) = h(r, j).h(r, pi(r))^-1. The solve pass takes j = K to N - 1 and sets
c(j) = acc(p(j)), then acc(r) = acc(r) + g(r, j).c(j) for every other row r of column
j. Every other parity column of row p(j) is smaller than j and has already been added,
so c(j) is the value of Section 8 of the Decoding Algorithm.

5.3 Tables
----------

The scan pass writes the tables below and the solve pass reads them.

=====================  ========================  ======================================
Table                  Organization              Access
=====================  ========================  ======================================
Information symbols    86 words x 8 symbols      one read per edge in the scan
Column table           512 x 33 bits             pivot row, pivot edge and its link,
                                                 one read per parity column
Edge table             2,728 x 29 bits           row, scaled coefficient and link of
                                                 every parity edge outside the pivot
Accumulators           512 x 8 bits, registers   pivot read and one push per cycle
Codeword buffer        32 x 128 bits             information beats, then parity
=====================  ========================  ======================================

A one-port RAM cannot read the pivot row and update a second row in one cycle, so the
accumulators are registers. A push is an exclusive OR in place with a decoded row
enable, and the pivot row is read through a two-stage multiplexer. A push to a row
whose read is in flight is added to the read copy as well.

5.4 Timing
----------

The scan takes one edge per cycle. A parity column of weight w takes max(1, w - 1)
cycles in the solve pass, so the weight-2 columns of the E2RC structure take one cycle
each. A test-code job takes 703 cycles back to back. The field tables are rebuilt only
when a job's field or polynomial differs from the previous job's, which adds about 30
cycles for GF(64) and about 210 for GF(256). These figures are measured by make test
(encoder_cycles).

6. DMA
======

The DMA issues every burst with ID 0, so read data and write responses return in request
order and order queues route them to their channels. It keeps at most eight reads and
eight writes outstanding. Read data and write responses are always accepted, so an error
response never stalls the bus.

6.1 Read buffers
----------------

A read channel requests a burst only while its buffer has room for every beat of it, so
credits are counted in beats. The channels and their buffers are listed below.

=================  =======  ============================================================
Channel            Beats    Use
=================  =======  ============================================================
LLR input          128      Eight 16-beat bursts, so one job's input can fill every read
HARQ buffer        64       Half of the reads while a job combines with its old buffer
Descriptor         4        Two-beat descriptor fetches
=================  =======  ============================================================

Each channel has its own RAM because rate recovery reads the LLR and HARQ channels in
the same cycle. A beat goes from the RAM into a two-entry stage of flops that feeds the
realigner, which turns 16-byte beats at any byte offset into the 8-byte stream.

6.2 Write buffer
----------------

The three write channels (HARQ write-back, output, completion records) share one 1R1W
RAM with regions of 16, 16 and 2 beats, since a completion record is one beat. Each
channel packs its 8-byte stream into 16-byte beats and stages one beat for the write
port, which the channels share round robin. A write burst is requested once all of its
beats are in the RAM. The write data channel reads the beats of each burst in AW order
into a two-entry stage of flops, ahead of the W handshake.

6.3 Reset and idle
------------------

RREADY and BREADY are driven by a copy of the reset synchronizer that is reset by the
block's rst_n, so they rise on the same edge as the synchronized reset. The DMA reports
idle, one cycle late, when no channel is offered or holds a command and no read, write or
W beat is owed on AXI. The descriptor fetcher reports idle, also one cycle late, when it
has picked no ring and no fetch is under way, and a descriptor held for CTRL.ENABLE
counts as idle. STATUS.IDLE includes both, so a fetch picked in the cycle in which
CTRL.ENABLE is cleared keeps it at 0.

6.4 Results and completion records
----------------------------------

``spb_offload_cpl`` takes a result once its stream outcome is in, writes its output data
and passes it to a four-entry completion queue, then takes the next result without
waiting for the write response. Output write responses return in command order and wait
in a queue of their own. A completion leaves the head of the queue when it needs no
response or its response is in, so completions reach the rings in acceptance order,
each after its own data.

A result can leave the decoder core before a software abort reaches it there, and its
status stays open until its completion leaves the queue. Every abort whose entry the
search in ``spb_ring_cq`` finds unfilled is therefore also marked in ``spb_offload_cpl``
by the low six bits of its sequence number. A converged or failed completion that leaves with its mark
set, or in the cycle of its abort, leaves as ABORTED with cause SW_ABORT. The output data
of such a job is still written, and its completion still waits for the write response.
An error response on that write takes precedence and gives cause AXI_WRITE. The search
treats the entry filled in the current cycle as filled, so an abort that arrives after
the completion has left does nothing.

``spb_ring_cq`` takes the rings with a ready record in round robin and issues one record
write every four cycles, with up to four writes in flight. A queue of ring numbers names
the ring of each response. An entry leaves its ring's queue, and CQ_TAIL moves, with the
response of its write. After a failed write the responses still owed to that ring are
dropped, and the ring issues again from its head once they are in. A ring that is stopped
with writes in flight also waits for them before its next record, so the next record
takes its index from CQ_TAIL under the size programmed at that time.

A record goes to the index before CQ_HEAD only as the rewrite of an index written since
the last write to CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE and not yet passed by CQ_TAIL.
Software that follows the phase may have read such a record and moved CQ_HEAD past it,
and holding the rewrite would stall the ring at CQ_HEAD - 1. Each ring counts these
indices from CQ_TAIL (``tried_q``). A write to a new index adds one and an OKAY response
removes one, so after a failed write the count stays above the writes in flight and
their rewrites skip the full check. A base or size write leaves no such index, but
writes issued before it can still be in flight to the old base. Until they have all
returned (``moved_q``), the count follows the writes in flight whatever their responses
are, so it is zero when the first record goes to the new base or size. The CQ_TAIL
register drops the bits above a smaller size in the cycle after the size changes, and
the read path masks it in that cycle.

The descriptor fetcher registers the ring it picks and forms the read address in the
next cycle, so the address add is off the path from the enable input through the
arbiter.

6.5 HARQ streams
----------------

``spb_offload_stream`` runs one stream at a time and ends it once rate recovery is done
and the last write-back beat has been sent. The stream's outcome then waits in a queue
of pending write-backs, whose depth is that of the outcome queue, and the two queues
share its room. Write-back responses return in command order and wait in a queue of
their own. The head of the pending queue leaves when it wrote nothing or its response
is in. It then releases its HARQ process and passes its outcome to the result path, so
releases and outcomes keep stream order. A software abort of a job that is waiting for
its response still leaves its buffer invalid at the release.

``spb_harq_ctl`` grants a process only while it is not held, so the next job on the
same process waits in the lock state of ``spb_offload_queue`` until the release and
then reads what the earlier job wrote back. A stream on another process starts as soon
as the stream before it has ended, and its old-buffer read can overlap the earlier
write-back response.
