==================================
Sprayberry-NBLDPC Design Review
==================================

The architecture was reviewed before design work by reading the requirements and the
plan and working concrete cases through it. Each finding below gives the failing case,
its severity, the change that was made, and the test or run that covers it. The covering
column names a test of ``make test`` (dv/tests/testlist.txt) where one exists, and says
so plainly where the covering test has not been written or does not yet pass.

1. Findings
===========

The findings and their status are listed below.

====  ==================================================  ========  ==========================================  ===========================================
No    Failing case                                        Severity  Fix                                         Covered by
====  ==================================================  ========  ==========================================  ===========================================
R1    The test code at 10 iterations with B = 2.n_m       high      Two sorter contexts per check engine on     ECN and FB unit testbenches measure the
      costs 160 layers of 32 cycles, 5,120 cycles per               alternate rows, VN engines take two         step and row interval at B = n_m and 2.n_m;
      codeword against 3,600, and the VN step ranks                 candidates per cycle, B at most 2.n_m,      top-level throughput not yet measured
      2.n_m candidates at one per cycle.                            layer pipeline under 128 cycles.
R2    A second COMMIT with no new load rewrites the       high      VALIDATE and COMMIT are refused with        Profile manager testbench (back-to-back
      derived fields of a copy that jobs still read.                PSLVERR while the shadow is referenced;     commits with jobs in flight)
                                                                    validation is a separate command.
R3    A failed completion write on one ring blocks the    high      One completion queue per ring, sized for    Not yet written (ring front end not built)
      single retire queue, so healthy rings stop.                   the ring's 16 jobs in flight; an error
                                                                    stops only its ring.
R4    A retransmission's HARQ read overtakes the          high      Per-process lock from the first buffer      Not yet written (HARQ path not built)
      previous job's write-back on AXI and combines                 access until write-back and read by the
      stale data.                                                   former, or invalidation.
R5    After a long layer, four short layers retire        high      In-order retire pointer per frame: layer    Decoder core testbench on the irregular
      first and the layer at distance 5 reads a stale               g issues only after every layer up to       profile; pending-write checker
      message.                                                      g - 5 has retired.
R6    Fixed 2,048-word regions reject in-spec profiles    high      Message memory of 32 pages of 256 words,    Decoder core testbench with large frames
      such as GF(256) N = 512 at n_m = 32.                          frames take consecutive pages in job        between small ones
                                                                    order (Section R11 to R16 below).
R7    A one-hypothesis-per-cycle former stages a test     high      Eight former lanes, one symbol per lane     Former testbench measures staging time for
      frame in 16,384 cycles and idles the array at a               every n_m + 1 cycles from two sorted half   both fields and erased symbols
      code change.                                                  lists.
R8    The encoder fetches rows in parity order from a     medium    A scan pass builds the encoder's own        Not yet written (encoder not built)
      layer-ordered table and needs two multipliers in              tables, then one parity column per cycle
      its loop.                                                     with one multiplier.
R9    Columns of weight 3 or 4 need extra edge-table      medium    Accepted as a stated limit, no target       Decoder core testbench measures the stall
      reads for their links, so two frames on one copy              applies to such codes.
      contend for the one-port table.
R10   A full-size soak, 30 top-level mutant builds and    medium    Short profiles in the soak, unit            CI timing of each make target
      the accuracy sweep exceed the CI budget.                      testbenches catch mutants, batched BP.
R11   A layer issued after the converging layer can       high      Decisions and row results are held per      Decoder core testbench (irregular profile
      change a decision before it is squashed, so a                 layer and applied at in-order retirement;   with unequal rows)
      converged frame packs a decision that fails                   a squashed layer leaves no trace.
      another row.
R12   An abort before write-back leaves the HARQ lock     high      An abort touches the buffer only while its  Not yet written (HARQ path not built)
      held for ever; an abort after its own write-back              job holds the lock, invalidates it if its
      invalidates a buffer that the next job already                write-back had begun, and always releases
      locked.                                                       the lock.
R13   Jobs accepted between the COMMIT write and the      high      VALIDATE is a separate command with a done  Profile manager testbench (acceptance and
      end of validation still take the old copy, so a               status; COMMIT only flips to a validated    COMMIT in the same cycle)
      commit does not take effect at the next job.                  shadow, in the cycle its APB write
                                                                    completes.
R14   Two frames that each need two of three regions      high      32 pages of 256 words allocated in job      Open for pairs above 32 pages (see below)
      cannot overlap, so staging the second idles the               order: the stated pair (16 and 12 pages)
      array for over 2,000 cycles at a code change.                 now stages during the first frame.
R15   Full-length GF(64) codes of column weight 4 need    high      E_MAX 2,728, 12-bit links, column weights   Profile manager testbench (largest
      2,728 edges, 341 table words and 6,820 message                outside the entry, 384-word edge tables,    profile); decoder core testbench
      words.                                                        8,192-word message memory.
R16   Short codes such as N = 16 over GF(256) cannot be   medium    A layer holds one to eight rows, closed by  Profile manager and decoder core
      arranged in layers of eight disjoint rows.                    a layer_last bit in the edge entry; idle    testbenches (short and rate-5/6 profiles)
                                                                    lanes stay unused.
====  ==================================================  ========  ==========================================  ===========================================

2. Open Points
==============

A frame pair whose pages add up to more than 32 still cannot overlap. The largest frame
(27 pages) followed by a GF(256) frame of N = 512, column weight 4 and n_m = 32 (20 pages)
is such a pair, and the second frame stages only after the first frame's output has been
read. Staging the next frame's channel messages separately from its C2V area would close
this, and is not designed yet.
