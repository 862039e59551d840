=========================================
Sprayberry-NBLDPC Interface Specification
=========================================

Sprayberry-NBLDPC decodes non-binary LDPC codes over GF(64) and GF(256) with codewords of
up to 4,096 bits, using profiles that software loads at run time. It ships as two builds
from one source. The Offload build (top ``spb_offload``) encodes and decodes jobs that
software posts on descriptor rings in system memory, through an AXI4 manager. The Inline
build (top ``spb_inline``) decodes bursts that arrive on an AXI4-Stream input and sends
one packet per job on an AXI4-Stream output, with 16 HARQ processes in on-chip SRAM.
Both builds have an APB4 register port and one interrupt, and run on one clock.

The algorithm, including the bit-exact message arithmetic, is defined in the
Sprayberry-NBLDPC Decoding Algorithm document.

1. Ports
========

1.1 Common ports
----------------

Both tops have the following ports.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
clk                in     1      Clock, 480 MHz target
rst_n              in     1      Asynchronous reset, active low
apb_psel           in     1      APB4 select
apb_penable        in     1      APB4 enable
apb_pwrite         in     1      APB4 write
apb_paddr          in     12     APB4 byte address
apb_pwdata         in     32     APB4 write data
apb_pstrb          in     4      APB4 write strobes
apb_pprot          in     3      APB4 protection (ignored)
apb_pready         out    1      APB4 ready
apb_prdata         out    32     APB4 read data
apb_pslverr        out    1      APB4 error
irq                out    1      Interrupt, level, active high
=================  =====  =====  ==============================================

1.2 Offload ports
-----------------

``spb_offload`` adds an AXI4 manager with 128-bit data and 40-bit addresses. Reads use
ID 0 and writes use ID 0. Bursts are INCR with AxSIZE = 4 (16 bytes), at most 16 beats,
and never cross a 4 KB boundary.

Read data and write responses are matched to their bursts in issue order, and the
block expects every RID and BID to be 0. A read beat with a non-zero RID, or a write
response with a non-zero BID, is accepted and counted against the oldest outstanding
burst as usual, but it is taken as an error response whatever RRESP or BRESP says, so
the transfer is handled as in Section 4.4.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
axi_awid           out    4      Write ID (0)
axi_awaddr         out    40     Write address
axi_awlen          out    8      Burst length minus one
axi_awsize         out    3      Beat size (4)
axi_awburst        out    2      Burst type (INCR)
axi_awcache        out    4      Cache attributes (0011)
axi_awprot         out    3      Protection (000)
axi_awvalid        out    1      Write address valid
axi_awready        in     1      Write address ready
axi_wdata          out    128    Write data
axi_wstrb          out    16     Write strobes
axi_wlast          out    1      Last write beat
axi_wvalid         out    1      Write data valid
axi_wready         in     1      Write data ready
axi_bid            in     4      Response ID
axi_bresp          in     2      Write response
axi_bvalid         in     1      Write response valid
axi_bready         out    1      Write response ready
axi_arid           out    4      Read ID (0)
axi_araddr         out    40     Read address
axi_arlen          out    8      Burst length minus one
axi_arsize         out    3      Beat size (4)
axi_arburst        out    2      Burst type (INCR)
axi_arcache        out    4      Cache attributes (0011)
axi_arprot         out    3      Protection (000)
axi_arvalid        out    1      Read address valid
axi_arready        in     1      Read address ready
axi_rid            in     4      Read ID
axi_rdata          in     128    Read data
axi_rresp          in     2      Read response
axi_rlast          in     1      Last read beat
axi_rvalid         in     1      Read data valid
axi_rready         out    1      Read data ready
=================  =====  =====  ==============================================

1.3 Inline ports
----------------

``spb_inline`` adds an AXI4-Stream subordinate for bursts and an AXI4-Stream manager for
output packets.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
axis_in_tdata      in     64     Eight bit LLRs, LLR 0 in bits 7:0
axis_in_tuser      in     48     Burst header, sampled on the first beat
axis_in_tlast      in     1      Last beat of the burst
axis_in_tvalid     in     1      Beat valid
axis_in_tready     out    1      Beat ready
axis_out_tdata     out    64     Output packet data
axis_out_tlast     out    1      Last beat of the packet
axis_out_tvalid    out    1      Beat valid
axis_out_tready    in     1      Beat ready
=================  =====  =====  ==============================================

2. Profiles
===========

A profile describes one code and its decoder settings. Eight slots each hold two
physical copies of a profile: the active copy, which new jobs use, and the shadow copy,
which software loads. A copy consists of a header and an edge table.

2.1 Header
----------

The header fields and their legal ranges are listed below. A value outside its range
makes the profile bad at validation (Section 2.5).

============  =====  ================================================================
Field         Bits   Range and meaning
============  =====  ================================================================
m             4      Field order, 6 (GF(64)) or 8 (GF(256))
poly          9      Primitive polynomial, bit i is the coefficient of x^i, degree m
n             10     N, symbols per codeword, 1 to 682, N.m at most 4,096
mrows         10     M, rows, 1 to 512, M < N
nm            6      n_m, message entries, 8 to 32
budget        7      Step budget B, n_m to 2.n_m
offset        7      Compensation offset, 0 to 127
iter_limit    6      Iteration limit, 1 to 63
punct[0..3]   10     P(RV), punctured parity columns for RV 0 to 3, 0 to M - 1
edges         12     E, edges in the table, 1 to 2,728
encodable     1      1 when encode jobs may use the profile
============  =====  ================================================================

K = N - M is the number of information symbols. Columns 0 to K - 1 are information
columns and columns K to N - 1 are parity columns, numbered in puncturing order. A
transmission for redundancy version RV omits parity columns K to K + P(RV) - 1.

2.2 Edge table
--------------

The edge table holds E entries of 32 bits in decoding order: layers in order, the rows
of a layer in order, and the edges of a row in any order. Software writes bits 19:0.
Bits 31:20 are derived at validation, and software writes them as zero (they are
ignored on write).

=======  ===========  ===============================================================
Bits     Field        Meaning
=======  ===========  ===============================================================
9:0      col          Column index, 0 to N - 1
17:10    coef         Coefficient, 1 to q - 1
18       row_last     Set on the last edge of a row
19       layer_last   Set on the last edge of the last row of a layer
31:20    link         Next edge of the same column, cyclic (derived)
=======  ===========  ===============================================================

A layer holds one to eight rows, and no column may appear twice in one layer. A row has
2 to 12 edges, and a column 1 to 4 edges. The last edge of the table must have both flags
set. The number of rows (row_last flags) must equal M, and the number of layers may not
exceed 512.

Validation also derives, for each copy, the weight of every column and, for every layer l
and distance d from 1 to 4, whether layer l shares a column with layer l - d counted
cyclically across the iteration boundary (layer l - d + L when l < d, with L layers). A
layer always shares its columns with itself at a distance that is a multiple of L. These
hazard masks tell the scheduler which earlier layers a layer must wait for. Column
weights and masks are not visible to software.

2.3 Encodability
----------------

When the encodable flag is set, validation also checks that every row has a unique
largest parity column (its pivot) and that every parity column is the pivot of exactly
one row. Encode jobs on a profile whose encodable flag is clear complete as bad profile
with cause NOT_ENCODABLE. Decode jobs do not depend on the flag.

2.4 Loading, validation and commit
----------------------------------

A slot is reconfigured in three steps.

1. Software writes the shadow header registers and the shadow edge table through the
   EDGE_PTR and EDGE_DATA registers of the slot. Every header or EDGE_DATA write marks
   the shadow DIRTY. EDGE_PTR writes are never refused and change no state.
2. Software writes VALIDATE to the slot's CMD register. The shadow becomes VALIDATING,
   the profile manager checks it, fills in the derived fields and leaves it GOOD or BAD
   with a cause. The slot's bit in VALIDATE_DONE is then set, with the VALIDATE_DONE
   interrupt cause.
3. Software writes COMMIT. In the cycle in which this APB write completes, the shadow
   becomes the active copy, takes a new commit generation, and the old active copy
   becomes the shadow. A BAD shadow can be committed: jobs on it then complete with
   status BAD_PROFILE.

A commit takes effect at the next accepted job. A job accepted in the same cycle as the
commit's APB completion uses the old copy, and no job is accepted in the cycle after it.
A job never changes copy after acceptance.

Writes, VALIDATE and COMMIT are refused with PSLVERR, and change nothing, in these cases:

===============================================  =========================================
Request                                          Refused when
===============================================  =========================================
Header write, EDGE_DATA write                    shadow referenced or VALIDATING
EDGE_DATA read                                   shadow referenced or VALIDATING
VALIDATE                                         shadow referenced or VALIDATING
COMMIT                                           shadow referenced, VALIDATING or DIRTY
===============================================  =========================================

A copy is referenced while its reference count is not zero. Every accepted job takes
one reference on the copy it is accepted on, also a job that will complete as
BAD_PROFILE or ABORTED, and releases it exactly once. A decoded or encoded job releases
it when its last read of the copy is done, at the end of decoding or encoding. Any other
job releases it when its result leaves the decoder core. In both cases the release comes
before the job's completion record is written (Offload) or its output packet begins
(Inline), so a completion that software has seen holds no reference. Between acceptance
and that point the cycle of the release depends on the traffic, and software learns of it
from the registers below.

REFCNT, shadow_writable and the refusals of the table above show a count as it stood at
the start of the cycle in which the APB access completes, so an access that completes in
the cycle of an acceptance or a release does not see it yet. When the shadow's count
returns to zero, or a validation ends, the shadow is writable again: the slot's
SHADOW_FREE bit is set and the SHADOW_FREE interrupt cause is raised, both within two
cycles. A shadow whose count is already zero when a commit leaves it behind also sets
SHADOW_FREE.

After reset both copies of every slot are DIRTY and no slot is committed. A job on a slot
that has never been committed completes as BAD_PROFILE with cause NOT_COMMITTED.

2.5 Validation rules
--------------------

Validation checks the rules below in this order, and a bad profile reports the first
rule that fails as its cause (SLOT_STATUS). The cause codes are listed in Section 6.

===  ==============  ====================================================================
No   Cause           Rule
===  ==============  ====================================================================
1    FIELD           m is 6 or 8
2    POLY            poly has degree m and x has order q - 1 modulo poly
3    LENGTH          1 <= N <= 682 and N.m <= 4,096
4    HEADER          1 <= M < N, M <= 512, 8 <= n_m <= 32, n_m <= B <= 2.n_m,
                     1 <= iter_limit <= 63, every P(RV) <= M - 1
5    EDGE_COUNT      1 <= E <= 2,728
6    COL_INDEX       every col < N
7    COEF            every coef is non-zero and below q
8    ROW_WEIGHT      every row has 2 to 12 edges
9    ROW_COUNT       the table holds exactly M rows and its last edge ends a row (edges
                     after the last row_last flag belong to no row, so any number of them
                     fails this rule)
10   LAYER           every layer holds 1 to 8 rows, the last edge ends a layer, a
                     layer_last flag sits only on a row_last edge, at most 512 layers
11   SHARED_COL      no column appears twice in one layer
12   COL_WEIGHT      every column has 1 to 4 edges
13   PIVOT           encodable profiles only: unique pivots (Section 2.3)
===  ==============  ====================================================================

3. Registers
============

All registers are 32 bits wide at word-aligned byte addresses. Reserved bits read as
zero and ignore writes. Byte strobes are ignored: every write writes the whole register.
An access to an unmapped or unaligned address completes with PSLVERR, reads returning
zero. Writes to read-only registers are ignored, without PSLVERR except at SQ_HEAD and
CQ_TAIL of an enabled ring (Section 3.3). Write-only registers (ABORT, CMD) read as
zero. irq follows IRQ_STATUS & IRQ_ENABLE in the cycle after the write that changes
either. PREADY is low while reset is asserted and until the synchronized reset ends.
Accesses complete with no wait state, except EDGE_DATA accesses, which wait for the
edge-table RAM (up to four cycles).

3.1 Global registers
--------------------

The global registers are listed below.

======  ==============  ======  ===========  =========================================
Offset  Name            Access  Reset        Description
======  ==============  ======  ===========  =========================================
0x000   ID              RO      0x53504231   Block identifier
0x004   VERSION         RO      see below    [15:0] version 0x0100, [16] 1 in Offload
0x008   CTRL            RW      1            [0] ENABLE: accept new jobs
0x00C   STATUS          RO      1            [0] IDLE, [15:8] jobs in flight
0x010   IRQ_STATUS      W1C     0            Interrupt causes (Section 3.4)
0x014   IRQ_ENABLE      RW      0            [6:0] enable per cause, read-write in both
                                             builds, also for causes the build never
                                             raises
0x018   SHADOW_FREE     W1C     0            [7:0] one bit per slot
0x01C   VALIDATE_DONE   W1C     0            [7:0] one bit per slot
0x020   ABORT           WO      -            Software abort (Section 5.4)
0x024   ACCEPTED        RO      0            Jobs accepted since reset
0x028   COMPLETED       RO      0            Jobs completed since reset
0x02C   ERROR_INFO      RO      0            Last AXI error: [1:0] ring, [2] output,
                                             HARQ or completion write, [3] descriptor
                                             fetch, [4] completion write, [4:2] zero
                                             for a data read
======  ==============  ======  ===========  =========================================

STATUS.IDLE is set when no job is in flight, no validation runs and no AXI transfer is
under way or owed (Offload): no descriptor fetch is under way, no descriptor or data
transfer waits to be issued, and no read waits for data, no write for W beats or its
response. A descriptor fetch counts from the cycle in which its ring is picked, and a
transfer from the cycle in which it is requested. At most one fetched descriptor waits
for CTRL.ENABLE to be set again. It is not in flight, and its job is accepted, and
counted in ACCEPTED and STATUS, only once CTRL.ENABLE is set. STATUS.IDLE follows these
conditions one cycle late. Clearing CTRL.ENABLE stops acceptance only: jobs already
accepted complete, and a descriptor fetch picked in the cycle in which the write of CTRL
completes still runs. Before a block reset, software clears CTRL.ENABLE and waits until
STATUS.IDLE reads 1, so the reset cuts no AXI transfer (Section 7).

In Inline, a header beat accepted in the cycle in which the write clearing CTRL.ENABLE
completes starts a job like any other, and no later header beat is accepted until
CTRL.ENABLE is set again. After a write that sets CTRL.ENABLE, the first header beat is
accepted in the cycle after the write completes at the earliest. Beats after the header
of an accepted burst do not depend on CTRL.ENABLE.

3.2 Slot registers
------------------

Slot s (0 to 7) has its registers at 0x100 + 0x40.s. Header registers read and write the
shadow copy.

======  ===========  ======  ======  ====================================================
Offset  Name         Access  Reset   Description
======  ===========  ======  ======  ====================================================
0x00    CMD          WO      -       [1:0] 1 VALIDATE, 2 COMMIT; other values PSLVERR
0x04    STATUS       RO      0x4000  see below
0x08    REFCNT       RO      0       [7:0] active copy count, [15:8] shadow copy count
0x0C    FIELD        RW      0       [3:0] m, [24:16] poly
0x10    SIZE         RW      0       [9:0] N, [25:16] M
0x14    DECODE       RW      0       [5:0] n_m, [14:8] budget, [22:16] offset,
                                     [29:24] iter_limit
0x18    PUNCT01      RW      0       [9:0] P(0), [25:16] P(1)
0x1C    PUNCT23      RW      0       [9:0] P(2), [25:16] P(3)
0x20    EDGES        RW      0       [11:0] E, [16] encodable
0x24    EDGE_PTR     RW      0       [11:0] index of the next EDGE_DATA access
0x28    EDGE_DATA    RW      -       Edge entry at EDGE_PTR; EDGE_PTR then increments
0x2C    LAYERS       RO      0       [9:0] layers of the shadow after validation
======  ===========  ======  ======  ====================================================

SLOT_STATUS fields:

=======  ==================  ==================================================
Bits     Field               Meaning
=======  ==================  ==================================================
7:0      active_gen          Commit generation of the active copy
8        active_committed    The slot has been committed since reset
9        active_bad          The active copy failed validation
13:10    active_cause        Cause of a bad active copy (Section 6)
14       shadow_writable     Shadow not referenced and not VALIDATING
17:16    shadow_state        0 DIRTY, 1 VALIDATING, 2 GOOD, 3 BAD
21:18    shadow_cause        Cause of a BAD shadow
22       active_copy         Physical copy that is active
=======  ==================  ==================================================

Each slot keeps a generation counter, 0 after reset, that increments by one, modulo
256, at every commit, so the first commit gives generation 1. Completions report the
generation of their job's copy, and jobs on a slot never committed report 0. LAYERS,
and the link bits (31:20) of an EDGE_DATA read, read 0 unless the shadow is GOOD.
shadow_cause and active_cause read 0 unless that copy is BAD. Writes to the read-only
registers STATUS, REFCNT and LAYERS are ignored without PSLVERR, and CMD reads as 0. An
EDGE_DATA access with EDGE_PTR at or above 2,728 completes with PSLVERR and does not
increment. A header or edge write to a shadow in state GOOD or BAD returns it to DIRTY.

3.3 Ring registers (Offload)
----------------------------

Ring r (0 to 3) has its registers at 0x400 + 0x40.r. In the Inline build these
addresses are unmapped.

======  ===========  ======  =====  =====================================================
Offset  Name         Access  Reset  Description
======  ===========  ======  =====  =====================================================
0x00    SQ_BASE_LO   RW      0      Submission ring base [31:5] (32-byte aligned)
0x04    SQ_BASE_HI   RW      0      [7:0] base [39:32]
0x08    SQ_SIZE      RW      0      [3:0] log2 of entries, 1 to 12
0x0C    SQ_TAIL      RW      0      Producer index, written by software
0x10    SQ_HEAD      RO      0      Consumer index, next descriptor to fetch
0x14    CQ_BASE_LO   RW      0      Completion ring base [31:4] (16-byte aligned)
0x18    CQ_BASE_HI   RW      0      [7:0] base [39:32]
0x1C    CQ_SIZE      RW      0      [3:0] log2 of entries, 1 to 12
0x20    CQ_HEAD      RW      0      Consumer index, written by software
0x24    CQ_TAIL      RO      0      Producer index, next record to write
0x28    CTRL         RW      0      [0] ENABLE, [2:1] priority (3 highest)
0x2C    STATUS       RW1C    0      [0] DESC_ERROR, [1] CPL_ERROR, [2] stopped (RO),
                                    [15:8] held completions (RO)
======  ===========  ======  =====  =====================================================

Indices count entries modulo the ring size. The submission ring is empty when
SQ_HEAD = SQ_TAIL, and the completion ring is full when CQ_TAIL + 1 = CQ_HEAD. Base,
size and index registers of an enabled ring are read-only (writes complete with
PSLVERR), except SQ_TAIL and CQ_HEAD. SQ_HEAD and CQ_TAIL ignore writes while the ring
is disabled too, and those writes complete without PSLVERR. Enabling a ring does not
change its indices.

Completion records of a ring are written only while the ring is enabled. A job of a
disabled ring still completes, and its record is held in the ring's completion queue
until the ring is enabled again. Held records are then written in order, at the base and
size programmed at that time. Record writes that started by the cycle in which the write
clearing ENABLE completes go to the addresses they started with, which were computed
while the base registers were read-only, and the ring writes no further record until
their responses have returned. A new completion ring base therefore never mixes with the
old one, whatever the order and timing of the writes to CQ_BASE_LO and CQ_BASE_HI. A
descriptor fetch of the ring picked by that cycle also runs. While ARREADY, AWREADY and
WREADY are high and no data transfer is under way or owed, the AR handshake of that
fetch comes at most four cycles, and the last AW handshake of those record writes at
most seven cycles, after that cycle.

CQ_TAIL counts modulo the CQ_SIZE in effect. A record is written at index CQ_TAIL of
the ring, and CQ_TAIL advances when the record's write response arrives, modulo the
CQ_SIZE of that cycle. A record write in flight while CQ_SIZE is written therefore
completes at its old address and then advances CQ_TAIL in the new size. For example,
with a 4-entry ring and the record of index 3 in flight, a change to 16 entries leaves
CQ_TAIL at 4 and the phase unchanged. A CQ_SIZE write reduces CQ_TAIL modulo the new
size at once, and the bits removed are lost. CQ_TAIL 7 of an 8-entry ring reads 3 after
a change to 4 entries and still reads 3 after a change back to 8 entries.

The phase inverts only when a write response advances CQ_TAIL to 0. A CQ_SIZE write
never changes the phase, even when it reduces CQ_TAIL to 0. After a resize, the records
left in memory from the old size can therefore carry the phase that software expects
next, and software that resizes a ring must rewrite its record area (or its expected
phase) before it enables the ring again.

3.4 Interrupt
-------------

irq is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. Each cause is set by its
event and cleared by writing one to it. A cause is set in the cycle of its event, so a
clear that completes in a later cycle clears it, and a cause whose event happens in the
same cycle as its clear stays set. The COMPLETION event is the acceptance of the last
beat of the output packet (Inline) or of the write response of the completion record
(Offload).

===  ==============  ============================================================
Bit  Cause           Event
===  ==============  ============================================================
0    COMPLETION      A completion record was written (Offload) or an output packet
                     ended (Inline)
1    SHADOW_FREE     A slot's shadow became writable (SHADOW_FREE register)
2    VALIDATE_DONE   A validation ended (VALIDATE_DONE register)
3    DESC_ERROR      A descriptor fetch got an error response (Offload)
4    CPL_ERROR       A completion write got an error response (Offload)
5    BURST_ERROR     A burst failed the length checks of Section 5.1 (Inline). The
                     cause is raised in job order, when the job enters the job queue
                     behind the older jobs, so it can come long after the burst's
                     TLAST, and always before the job's packet begins
6    DATA_ERROR      A job's data transfer got an error response (Offload)
===  ==============  ============================================================

4. Offload Jobs
===============

4.1 Descriptor
--------------

A submission ring entry is a 32-byte descriptor, little-endian.

=====  ======  ================  ======================================================
Word   Bits    Field             Meaning
=====  ======  ================  ======================================================
0      0       op                0 decode, 1 encode
0      3:1     slot              Profile slot
0      5:4     rv                Redundancy version
0      9:6     harq              HARQ process (decode)
0      10      new_data          1: replace the HARQ buffer, 0: combine (decode)
0      31:16   tag               Returned in the completion
1      31:0    in_addr[31:0]     LLR buffer (decode) or info buffer (encode), any byte
2      7:0     in_addr[39:32]
3      15:0    length            Bytes of the input buffer
4      31:0    out_addr[31:0]    Output buffer, 16-byte aligned
5      7:0     out_addr[39:32]
6      31:0    harq_addr[31:0]   HARQ buffer of N.m bytes, 16-byte aligned (decode)
7      7:0     harq_addr[39:32]
=====  ======  ================  ======================================================

A decode job's input holds (N - P(RV)).m LLRs, one signed byte each, in transmitted
order. An encode job's input holds K.m information bits packed from bit 0 of byte 0. A
length that differs from the profile's value completes the job as ABORTED with cause
LENGTH. Decode output is K.m information bits packed the same way. Encode output is the
(N - P(RV)).m transmitted bits packed the same way. Output and HARQ writes always cover
whole 16-byte beats, and bytes beyond the data are written as zero.

4.2 Completion record
---------------------

A completion ring entry is a 16-byte record, little-endian.

=====  ======  ===============  ======================================================
Word   Bits    Field            Meaning
=====  ======  ===============  ======================================================
0      15:0    tag              From the descriptor
0      17:16   status           Section 6
0      23:18   iters            Iteration count (0 for aborted and bad profile jobs)
0      31:24   gen              Commit generation of the job's copy
1      3:0     cause            Section 6
1      4       harq_erased      The job combined with an erased buffer
1      5       op               From the descriptor
1      8:6     slot             From the descriptor
2      15:0    seq              Acceptance sequence number over every ring, encode
                                and decode, 0 for the first job after reset, modulo
                                65,536
3      0       phase            Inverts each time CQ_TAIL wraps to 0, starts at 1
=====  ======  ===============  ======================================================

A record is written only after every data write of its job has its response. Records of
one ring are written in the order in which the ring's jobs were accepted. Up to four
record writes can be in flight. CQ_TAIL moves past a record only when its write response
has returned, and in ring order, so the records below CQ_TAIL are always complete. Each ring holds
up to 16 jobs between acceptance and the write of their record, and fetches no further
descriptor while 16 are held, so a full or stopped completion ring holds back only its
own ring.

4.3 Arbitration
---------------

A descriptor is fetched from the enabled, non-empty, non-stopped ring with the highest
priority that has room for another job. Rings of equal priority are served round robin,
one descriptor at a time.

4.4 Errors
----------

An error response (SLVERR or DECERR) on a descriptor fetch stops the ring's fetching,
sets its DESC_ERROR bit and the DESC_ERROR cause; the ring's accepted jobs still
complete. An error response on a job's data read or write ends the job as ABORTED with
cause AXI_READ or AXI_WRITE. Every outstanding beat and response is still accepted, and
the next job then starts. An error response on a completion write keeps that record and
every later record of the ring in its completion queue, sets CPL_ERROR and stops the
ring. The responses of the ring's later record writes that were already in flight are
then dropped whatever they say. These are the ring's record writes whose AW handshake
comes after that of the failed write and before the ring restarts. While AWREADY and
WREADY are high and no data transfer is under way or owed, the last of them has its AW
handshake at most seven cycles after the B handshake of the error response. Software
clears CPL_ERROR and DESC_ERROR by writing one to them, which restarts the ring once
every dropped response has returned. Held records are then written again in order from
CQ_TAIL, at the same indices and with the same content and phase, and each is counted
once, by the COMPLETION cause and the COMPLETED counter, at the OKAY response that
advances CQ_TAIL.

An error response does not mean that the write missed memory. While CPL_ERROR is set,
the record at CQ_TAIL and up to three records beyond it (every record whose write was
in flight at the error) may already be in memory with the new phase. Software that
follows the phase may consume them and advance CQ_HEAD past them, before or after it
clears CPL_ERROR. The rewrite of such an index carries the record that software has
already read, and it reaches memory before any later record of the ring, so software
that follows the phase sees each completion exactly once. The rewrites of the indices
that were written before the error are not held by the full check, because software may
already have moved CQ_HEAD past them. A write to CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE ends
this, and every later index of the ring is checked against CQ_HEAD again. This includes
the rewrites of records whose writes were in flight at the base or size write and failed
or were dropped.

The descriptor whose fetch got the error response is not consumed: SQ_HEAD keeps its
index, and the descriptor is fetched again when the ring restarts. A fetch that is under
way when a ring stops still completes, and its job is accepted. A job ended by an error
response on a data read or write leaves its HARQ buffer as a software abort does (Section
5.4), so an error response on the write-back always invalidates the buffer. When errors
of two kinds are reported in one cycle, ERROR_INFO records the descriptor fetch or
completion write error.

5. Inline Jobs
==============

5.1 Burst
---------

A burst is a sequence of beats on axis_in ending with TLAST. The header on TUSER of the
first beat names the job.

======  ===========  ===========================================================
Bits    Field        Meaning
======  ===========  ===========================================================
15:0    tag          Returned in the output packet
18:16   slot         Profile slot
20:19   rv           Redundancy version
24:21   harq         HARQ process
25      new_data     1: replace the HARQ buffer, 0: combine
38:26   llr_count    LLRs in the burst
47:39   -            Reserved, zero
======  ===========  ===========================================================

The burst holds ceil(llr_count / 8) beats. The LLRs of a partial last beat are taken from
its low bytes, and the other bytes are ignored. The job is accepted when its header beat
is accepted. A burst whose TLAST comes on another beat than the header announces, or
whose llr_count differs from (N - P(RV)).m for the slot's active copy (the count of
LLRs actually received is compared with llr_count to the LLR, not only to the beat),
completes as ABORTED with cause LENGTH, and the rest of the burst up to TLAST is accepted
and dropped. A header with llr_count 0 announces no beat, so its TLAST is always on
another beat, even on the header beat itself.

The profile checks of Section 6 come first, and a bad or uncommitted copy has no length
to compare llr_count with. BURST_ERROR is therefore raised as listed in the following
table.

==================  ==================  ==================  ===============  ===========
Active copy         TLAST               llr_count           Completion       BURST_ERROR
==================  ==================  ==================  ===============  ===========
Good                Announced beat      (N - P(RV)).m       Decoded          No
Good                Announced beat      Another value       ABORTED, LENGTH  Yes
Good                Another beat        Any                 ABORTED, LENGTH  Yes
Bad, uncommitted    Announced beat      Any                 BAD_PROFILE      No
Bad, uncommitted    Another beat        Any                 BAD_PROFILE      Yes
==================  ==================  ==================  ===============  ===========

5.2 Output packet
-----------------

Every accepted job produces exactly one packet on axis_out, in acceptance order. Beat 0 is
a header. Converged and failed jobs follow it with ceil(K.m / 64) beats of information
bits, bit b in beat 1 + b / 64 at position b mod 64, and the bits of the last beat past
K.m are zero. TLAST marks the last beat.

======  ===========  ===========================================================
Bits    Field        Meaning
======  ===========  ===========================================================
15:0    tag          From the burst header
17:16   status       Section 6
23:18   iters        Iteration count
31:24   gen          Commit generation of the job's copy
35:32   cause        Section 6
36      harq_erased  The job combined with an erased buffer
39:37   slot         From the burst header
52:40   info_bits    K.m for converged and failed jobs, 0 otherwise
63:53   -            Zero
======  ===========  ===========================================================

axis_out holds its data under TREADY backpressure. A job does not release its decoder
resources until its packet is accepted, so backpressure eventually stops axis_in.

5.3 HARQ processes
------------------

Each of the 16 processes has an on-chip buffer of 4,096 LLRs, together with the slot and
generation of the copy that wrote it and a valid flag. A new-data job replaces the
buffer. A retransmission whose slot and generation match a valid buffer combines with
it. Otherwise it combines with an erased buffer and reports harq_erased. Because the
generation wraps after 256 commits, every commit of a slot clears the valid flag of each
process tagged with that slot and the new generation, so a buffer combines only with
jobs of the commit that wrote it. The rule also covers a buffer still held by its job.
In Offload a job gives back its copy when decoding ends but holds its process until the
write-back response, so commits can reach the job's generation again in between. A
commit that names the job's slot and generation then leaves the buffer invalid at the
release. The same rules apply to the Offload HARQ buffers in system memory, whose
identity and validity the block keeps for each process.

A job holds its process from its first access to the buffer until the combined buffer
has been written back and read by the symbol former, or has been invalidated. In Inline
one HARQ stream runs at a time. In Offload the next stream can start as soon as the
write-back data of the stream before it has been sent, while its write response is still
owed, provided that the two jobs name different processes. The buffers of different
processes must therefore not overlap in system memory. A job whose process is still
held waits at the head of the job queue until the release, and the jobs behind it wait
too. A job checks identity and validity when it takes its process, so a job on the same
process as an earlier job combines with that job's result. Jobs of the two builds pass
through the core in acceptance order, and in Offload the releases and the completion
records also keep that order.

5.4 Abort
---------

In Offload, a write to ABORT with [31] set aborts the job of ring [17:16] with tag [15:0]
that was accepted first and has not completed. In Inline, a write with [31] set aborts
the oldest job that has not completed. A write that matches no job does nothing. The
aborted job is squashed at any stage, its outstanding transfers drain, and it completes
as ABORTED with cause SW_ABORT and iteration count 0. Its HARQ buffer is touched only
while the job holds the process lock: the buffer is invalidated if the job's write-back
had begun, and the lock is released in every case. An abort that arrives after the job's
final status is fixed (its completion record or packet is under way) does nothing. The
status of a job that has failed one of the checks of Section 6 is final, so an abort of
such a job also does nothing. In Inline that job, and a job whose packet is under way,
still counts as the oldest job that has not completed, so the abort is not passed on to a
later job.

6. Statuses and Causes
======================

Each job completes exactly once with one of these statuses.

=====  ============  ================================================================
Code   Status        Meaning
=====  ============  ================================================================
0      CONVERGED     Every row satisfied (decode), or codeword produced (encode)
1      FAILED        Iteration limit reached without convergence
2      ABORTED       Software abort, length mismatch or AXI error
3      BAD_PROFILE   The slot's active copy is bad, uncommitted or not encodable
=====  ============  ================================================================

A job's status is decided by the first of these checks that fails: the slot has been
committed (NOT_COMMITTED), its active copy is good (PROFILE_BAD), an encode job's copy is
encodable (NOT_ENCODABLE), the input length matches (LENGTH). Jobs that fail a check
leave the HARQ process untouched. Encode jobs and jobs that are not decoded report an
iteration count of 0, and only a decode retransmission can report harq_erased.

The job cause codes are listed below.

=====  ===============  ============================================================
Code   Cause            Meaning
=====  ===============  ============================================================
0      NONE             Converged or failed
1      PROFILE_BAD      Active copy failed validation
2      NOT_COMMITTED    Slot never committed since reset
3      LENGTH           Input length disagrees with the profile or the header
4      SW_ABORT         Aborted by software
5      AXI_READ         Error response on a data read
6      AXI_WRITE        Error response on a data write
7      NOT_ENCODABLE    Encode job on a profile without the encodable flag
=====  ===============  ============================================================

The profile cause codes (SLOT_STATUS) are: 0 OK, 1 FIELD, 2 POLY, 3 LENGTH, 4 HEADER,
5 EDGE_COUNT, 6 COL_INDEX, 7 COEF, 8 ROW_WEIGHT, 9 ROW_COUNT, 10 LAYER, 11 SHARED_COL,
12 COL_WEIGHT, 13 PIVOT.

7. Reset
========

The block has one clock domain and one reset. rst_n is asserted asynchronously and
deasserted through a synchronizer, so the logic leaves reset on the second rising edge of
clk after rst_n rises. While rst_n is low and until then, no port accepts a transfer:
apb_pready, axis_in_tready, axi_arvalid, axi_awvalid, axi_wvalid, axi_rready,
axi_bready and axis_out_tvalid are low, and irq is low.

The first cycle after the synchronized reset ends is the first in which a port samples
its inputs. An APB setup phase in that cycle completes in the next cycle without wait
states, and so does an access that a manager held across the reset. axis_in_tready
rises in the second cycle, so a burst beat offered from the first cycle on is accepted
in the second (CTRL.ENABLE resets to 1). A burst that arrives right after reset is
therefore accepted and completes as BAD_PROFILE with cause NOT_COMMITTED. axi_rready and
axi_bready are high from the first cycle on whenever the DMA can take a response, which
includes every cycle in which nothing is outstanding.

Reset clears every register, ring index, reference count, lock and queue. RAM contents
are not reset, so after reset every profile copy is DIRTY and uncommitted, every HARQ
buffer is invalid, and every ring is disabled. A reset during traffic loses the jobs in
flight without completions, and AXI transfers already issued are abandoned, so the
system must then reset the interconnect with the block. To reset the block alone,
software clears CTRL.ENABLE and waits until STATUS.IDLE reads 1: no job is then in
flight and nothing is outstanding on AXI.

8. Ordering of Simultaneous Requests
====================================

The outcome of every pair of requests that can meet on one resource is listed below.

===========================================  =============================================
Requests in one cycle or overlapping         Outcome
===========================================  =============================================
COMMIT completes and a job is accepted on    The job takes the old copy
the slot
Job accepted and job released on one copy    The count is unchanged
Shadow count reaches zero and a write,       The write, VALIDATE or COMMIT is refused if
VALIDATE or COMMIT to it                     its APB transfer completes before the count
                                             is zero, and accepted from the next cycle
APB access to a slot during its validation   Header reads, STATUS and REFCNT complete;
                                             writes, EDGE_DATA and VALIDATE or COMMIT
                                             are refused
COMMIT on another slot during a validation   Independent, both proceed
Validation of two slots                      Validations are serialized in request order;
                                             the second stays VALIDATING until it runs
Abort and the job's completion               If the completion's status is fixed first,
                                             the abort does nothing; otherwise the job
                                             completes ABORTED
Abort and an error response on the job's     The job completes ABORTED with cause
output write (Offload)                       AXI_WRITE, and DATA_ERROR is raised
Two jobs on one HARQ process                 The later job's stream starts after the
                                             earlier job's write-back and combines with
                                             its result, or with an erased buffer if the
                                             earlier job was aborted after its write-back
                                             had begun
Two Offload jobs on different HARQ           The later job's stream can start while the
processes                                    earlier job's write response is owed, and
                                             the earlier job still completes first
IRQ cause event and W1C clear of it          The cause stays set
SQ_TAIL write and descriptor fetch           The fetch uses the value before the write
CQ_HEAD write and record write               The record write uses the value before
Ring ENABLE cleared and a record ready       The record is held until ENABLE is set
CQ_SIZE write and a record write in flight   The record completes at its address, and
                                             CQ_TAIL advances in the new size
Completion write error and later record      The later responses of the ring are dropped,
writes of the ring in flight                 OKAY or not, and their records are written
                                             again after the restart
CPL_ERROR cleared after software consumed    The rewrites of those indices are not held
records beyond CQ_TAIL                       by the full check, and each completion is
                                             seen once by software that follows the phase
CTRL.ENABLE cleared and a descriptor fetch   The fetch runs and STATUS.IDLE reads 0
picked in that cycle                         until its data has arrived
CTRL.ENABLE cleared and an Inline header     The job is accepted and completes, and
beat accepted in that cycle                  later header beats wait
Inline ABORT completes in the cycle in       The abort sees that job and aborts it if it
which a header beat is accepted              is the oldest job not yet completed
Abort and the job's HARQ write-back          The job completes ABORTED. The buffer is
                                             kept if the write-back had not begun,
                                             invalidated if it had begun and the job
                                             held the process, and left as the job wrote
                                             it once the process had been released
Completion write error on one ring           Other rings continue
===========================================  =============================================
