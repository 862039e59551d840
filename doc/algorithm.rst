=====================================
Sprayberry-NBLDPC Decoding Algorithm
=====================================

The decoder runs the low-memory extended min-sum (EMS) algorithm of *Low-Complexity,
Low-Memory EMS Algorithm for Non-Binary LDPC Codes* (Voicila, Declercq, Verdier,
Fossorier, Urard) on a layered schedule. This document defines every operation to the
bit, so that the fixed-point C++ model and the RTL give identical messages, decisions,
statuses and iteration counts. The profile format and the registers are defined in the
Interface Specification, Sections 2 and 3.

1. Field and Symbols
====================

A profile selects GF(2^m) with m = 6 (q = 64) or m = 8 (q = 256) and a primitive
polynomial p(x) of degree m. A symbol is an m-bit value in polynomial form: bit i is the
coefficient of x^i. Addition is bitwise exclusive OR. The product of two symbols is the
polynomial product reduced modulo p(x). The inverse of a non-zero symbol is the unique
symbol whose product with it is 1.

A codeword has N symbols. Symbol j occupies codeword bits j.m to j.m + m - 1, and
codeword bit j.m + i is bit i of symbol j. Row r of the parity-check matrix H holds the
edges (r, v) with non-zero coefficients h(r, v), and a codeword c satisfies row r when
the sum over its edges of h(r, v).c(v) is zero.

2. Numbers
==========

2.1 Channel LLRs
----------------

A bit LLR is an 8-bit two's complement value lambda = log(P(b = 0) / P(b = 1)) in
arbitrary units. The value -128 is read as -127, so every LLR lies in -127 to 127.
HARQ combination adds the stored and the received LLR and saturates the sum to -127 to
127. A punctured bit enters the combination as 0.

2.2 Message entries
-------------------

A message is a list of exactly n_m entries plus a compensation value. An entry holds a
symbol and a 7-bit unsigned cost. The cost is a distance from the most likely symbol:
0 is the most reliable value and larger costs are less reliable. Costs are saturated to
127 whenever a message is written. Sums of two costs inside an engine are kept to 8 bits
(0 to 254) and are never saturated before they are compared.

A valid message satisfies three invariants:

* its n_m symbols are distinct,
* its costs are in non-decreasing order (entry 0 is the most reliable),
* the compensation value is no smaller than the cost of the last entry, so it is never
  more reliable than any entry.

The compensation value stands for the cost of every symbol that the message does not
list. It corresponds to the paper's compensation gamma of Section III with its global
offset, written for costs instead of log-density ratios: gamma = B[n_m] + offset, where
B[n_m] is the cost of the first value that the truncation dropped. Every compensation
below adds the profile's offset (0 to 127) and saturates at 127.

2.3 Saturation
--------------

sat(x) = min(x, 127) for the non-negative sums used below.

3. Symbol Former
================

The former turns the m combined bit LLRs of one codeword symbol into its channel message.

The hard bit is h_i = 1 when lambda_i < 0, and 0 otherwise. The cost of a hypothesis a is
the sum of abs(lambda_i) over the bits i where a_i differs from h_i, so the hard decision
costs 0.

The bits are split into a low half (bits 0 to m/2 - 1) and a high half (bits m/2 to
m - 1), each with 2^(m/2) values (8 for GF(64), 16 for GF(256)). The cost of a half value
is the sum of abs(lambda_i) over the differing bits of that half (up to 4 x 127 = 508). Each
half list holds all values of its half, sorted by cost and, for equal costs, by the half
value ascending.

The full list is produced by the sorter rule of Section 5.2 with the low list as the row
operand A and the high list as the column operand B. Both operands have 2^(m/2) entries
in place of n_m, so the sorter has 2^(m/2) cells and a push needs p + 1 < 2^(m/2). Sums
of half costs are kept to 10 bits, and the symbol of a pop is a = low | (high << m/2) in
place of the exclusive OR. Every pair is a different symbol, so no candidate is
dropped. The first n_m + 1 pops are taken. Entry k is (symbol of pop k, sat(cost of pop
k)) for k < n_m, and the compensation value is sat(cost of pop n_m + offset).

An erased symbol (all m LLRs zero) gives the symbols 0, 1, 2 and so on with cost 0 and a
compensation value equal to the offset.

The channel message of a punctured or never transmitted symbol follows from its zero
LLRs in the same way.

4. Variable Node Step
=====================

The elementary variable step vn(A, B) combines two messages into one. The candidates are
listed in this order:

1. For k = 0 to n_m - 1, the symbol A[k].sym with cost A[k].cost + b, where b is the
   cost of that symbol in B if B lists it, and B.comp otherwise.
2. For k = 0 to n_m - 1, when B[k].sym is not listed in A, the symbol B[k].sym with cost
   A.comp + B[k].cost.

All candidates have distinct symbols. They are sorted by cost, and candidates of equal
cost keep the listed order (a stable sort). Let t_min be the smallest cost. The output
entry k is the k-th sorted candidate with cost sat(cost - t_min), for k < n_m. Let next
be the cost of sorted candidate n_m if there is one, and A.comp + B.comp otherwise. The
output compensation is sat(next - t_min + offset).

Every candidate cost is at most A.comp + B.comp, so the output is a valid message.

4.1 Variable-to-check message
-----------------------------

The message U(c, v) sent from variable v to row c starts as the channel message of v and
is combined, one sibling at a time, with the check-to-variable messages of the other
edges of v: U = vn(U, C2V(s)) for each sibling s in link order, starting with the link
of the edge (c, v) itself and following the links until the ring returns to (c, v). A
column of weight 1 sends its channel message unchanged.

In the first iteration, a sibling whose layer comes later in the decoding order than the
layer of (c, v) has no message yet and is left out of the chain. The message memory is
never cleared.

5. Check Node
=============

5.1 Permutation
---------------

Before the check node, every symbol of U(c, v) is multiplied by h(c, v). Each output of
the check node is divided by h(c, v) (multiplied by its inverse) to give the new
C2V(c, v). Costs, entry order and compensation values pass unchanged.

5.2 Elementary check step
-------------------------

The elementary check step ecn(A, B) follows the sorter of Section IV.C of the low-memory
EMS paper, with A as the row operand and B as the column operand. The sorter is an
ordered list of candidates (cost, i, p), each the pair of row i of A and column p of B
with cost A[i].cost + B[p].cost.

1. Load: the list holds (A[i].cost + B[0].cost, i, 0) for i = 0 to n_m - 1, in order of
   i. Because A is sorted, the list is sorted.
2. Pop: the head of the list is removed. Its symbol is A[i].sym xor B[p].sym.
3. Output: if the symbol is not yet in the output, the entry (symbol, sat(cost)) is
   appended to the output. A repeated symbol is dropped.
4. Push: if p + 1 < n_m, the candidate (A[i].cost + B[p + 1].cost, i, p + 1) is inserted
   after every list element whose cost is less than or equal to its own.
5. Steps 2 to 4 repeat until the output holds n_m entries or the number of pops reaches
   the step budget B (n_m to 2.n_m). Dropped pops count towards the budget.

The compensation value bounds the cost of every symbol that the output does not list.
Such a symbol is either a matrix candidate not yet popped, at least h (the cost at the
head of the list when the loop ends), or a pair that uses an unlisted symbol of an
input, at least A[0].cost + B.comp or A.comp + B[0].cost. With c_last the unsaturated cost
of the last entry that a pop appended to the output,

    x    = min(h, A[0].cost + B.comp, A.comp + B[0].cost)
    comp = sat(max(x, c_last) + offset)

Sums of two costs are 8-bit, and the sum max(x, c_last) + offset is taken at full width
before sat. The input compensation terms matter when an input is nearly
uninformative, such as the message of a punctured symbol: without them the output would
claim that every unlisted symbol is far less likely than the listed ones.

When the budget runs out with fewer than n_m outputs, the remaining entries are filled in
order with the lowest symbols (0 to q - 1) that are not yet in the output, each with the
compensation value as its cost. The first pop always appends an entry, so c_last is
defined.

The list never empties, because the budget of at most 2.n_m pops is smaller than the
n_m x n_m candidates. The first pop of two messages with entry 0 at cost 0 has cost 0,
so check outputs keep entry 0 at cost 0.

5.3 Forward-backward order
--------------------------

A row of degree dc has inputs U_0 to U_(dc-1) (permuted variable-to-check messages in the
order in which its edges are stored). Its outputs V_0 to V_(dc-1) are:

* dc = 2: V_0 = U_1 and V_1 = U_0, with no step.
* dc >= 3: forward messages F_0 = U_0 and F_k = ecn(F_(k-1), U_k) for k = 1 to dc - 2;
  backward messages B_(dc-1) = U_(dc-1) and B_k = ecn(U_k, B_(k+1)) for k = dc - 2 down
  to 1; outputs V_0 = B_1, V_(dc-1) = F_(dc-2) and V_k = ecn(F_(k-1), B_(k+1)) for
  k = 1 to dc - 2.

A row therefore takes 3.(dc - 2) elementary steps. The operand order matters, because the
sorter keeps candidates of equal cost in their load and push order.

6. Decisions and Stopping
=========================

6.1 Decision
------------

The decision of edge (c, v) is the symbol of the first sorted candidate of vn(U(c, v),
C2V(c, v)), with C2V(c, v) the new message of this layer. No truncation is needed.
Before the first layer, the stored decision of every column is entry 0 of its channel
message.

6.2 Row result
--------------

Row c is satisfied when the sum over its edges of h(c, v).d(c, v) is zero, where d(c, v)
is the decision of the edge from this layer. The row is unchanged when every decision
d(c, v) equals the stored decision of v. The stored decisions of the row's columns are
then replaced by d(c, v).

6.3 Convergence and iteration count
-----------------------------------

Rows are processed in decoding order: layers in order, rows of a layer in order, and
iterations one after another. A counter of consecutive good rows is cleared when a row
is not satisfied or not unchanged, and is otherwise incremented (it saturates at M).
After the last row of a layer, the frame has converged if the counter is at least M.
All writes of the converging layer are kept, and no later layer of the frame takes
effect.

The iteration count is the 1-based iteration of the converging layer. A frame that has
not converged after the last layer of iteration iter_limit has failed, with an iteration
count equal to iter_limit. Because the counter is tested only at layer ends, the final
decisions satisfy every row of a converged frame.

6.4 Output
----------

The information bits are the first K.m bits of the codeword formed by the stored
decisions, K = N - M, so info bit j.m + i is bit i of decision j. Failed frames output
their decisions in the same way.

7. Schedule
===========

The decoder processes the layers of one iteration in stored order and repeats for up to
iter_limit iterations. The hardware may overlap layers of one frame and interleave two
frames, but every read of a message must return the value that this sequential order
gives. A layer of a converged frame that the hardware had already started is discarded
completely: neither its messages nor its decisions nor its row results take effect.

8. Encoding
===========

An encoder job takes K.m information bits as symbols 0 to K - 1. Parity columns K to N - 1
are solved in column order. The pivot row of parity column j is the row in which j is the
largest parity column. Column j takes the value that satisfies its pivot row from the
columns already known: c(j) = h(r, j)^-1 . (sum over the other edges (r, v) of h(r, v).c(v)).
A profile is encodable when every row has a unique largest parity column and every parity
column is the largest of exactly one row. This structure is the efficiently encodable
structure of Section III of *The Design of Efficiently-Encodable Rate-Compatible LDPC
Codes* (Kim, Ramamoorthy, McLaughlin), with GF coefficients on its edges.

The output of an encode job for redundancy version RV is the codeword without parity
columns K to K + P(RV) - 1, in codeword bit order.

9. Rate Recovery
================

A transmission for redundancy version RV carries the codeword bits without parity columns
K to K + P(RV) - 1, in codeword order. Rate recovery places the received LLRs at their
codeword positions and sets the punctured positions to 0. A new-data job replaces the
HARQ buffer with this stream. A retransmission adds it to the buffer with saturation
(Section 2.1). The symbol former reads the combined buffer.

10. Accuracy
============

The fixed-point model is measured against floating-point q-ary belief propagation (BP) on
the test code with BPSK over AWGN. The test code is a GF(64) code with N = 256 and rate
1/2, decoded with n_m = 16, B = 32, an offset of 6 and 10 iterations. It has 16 layers of
8 rows, and no column is in two layers fewer than four apart, counted cyclically across
the iteration boundary. Its columns have weight 2 except the final parity column, of
weight 1, and its rows have weight 4 except one row of weight 3. Both decoders see the
same noisy frames. BP takes the natural-log LLRs 2y/sigma^2, follows the layered order of
Section 7 with the same iteration limit and stops at the first iteration whose hard
decision satisfies every row. The model takes round(8 x LLR) clipped to -127 to 127 and
the test code's offset. A frame error is any wrong codeword symbol.

Each decoder's crossing of a frame error rate (FER) of 10^-2 is found by linear
interpolation of log FER between the two Eb/N0 points around it. The model must cross
at most 0.4 dB after BP, measured over 5,000 frames per point. `make accuracy` fails when
the gap exceeds 0.4 dB or when either curve does not cross within its points.

10.1 Seeds
----------

The codewords and noise of every chunk of 250 frames are drawn from the seed family, the
Eb/N0 point and the chunk number. The points are 0.2 dB apart. The LLR scale of 8 and the offset of 6 were chosen on seed family 1.
`make accuracy` uses seed family 2, which played no part in that choice, and the scale
and offset were not changed after it ran.

10.2 Confidence intervals
-------------------------

Every FER is given with its 95% Wilson score interval. The lower and upper bounds of all
points are interpolated in the same way as the FER, which gives an interval on each
crossing. The gap interval pairs the early end of one crossing with the late end of the
other, so it is wider than a joint 95% interval. The pass or fail decision uses the gap
itself, and the interval is printed beside it.

10.3 Results
------------

The table below gives the crossings of both seed families over 5,000 frames per point,
with their intervals. `make accuracy` runs seed family 2, and `accuracy.py --seed 1`
selects seed family 1.

.. list-table::
   :header-rows: 1

   * - Seed family
     - BP crossing (dB)
     - Model crossing (dB)
     - Gap (dB)
   * - 1 (scale and offset chosen)
     - 1.535 (1.503 to 1.577)
     - 1.882 (1.850 to 1.925)
     - 0.347 (0.273 to 0.422)
   * - 2 (confirmation)
     - 1.528 (1.491 to 1.575)
     - 1.878 (1.842 to 1.926)
     - 0.350 (0.268 to 0.435)

Both gaps meet the 0.4 dB target. The upper ends of both gap intervals lie above
0.4 dB, so 5,000 frames per point do not show the target met with 95% confidence.

10.4 Weight-4 columns
---------------------

The edge-limit profile gf64_n682_w4full (GF(64), N = 682, every column of weight 4,
every row of weight 8, n_m = 32, B = 64, offset 2) decodes far worse than BP. Its frames
are random codewords drawn from the null space of H, because the profile is not
encodable. The table below gives the frame errors of both decoders on the same 100
frames per point (seed family 2, LLR scale 8). No make target reproduces the figures of
this section.

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - BP errors
     - Model errors
   * - 2.5
     - 41
     - 100
   * - 3.0
     - 0
     - 81
   * - 3.5
     - 0
     - 3

The model's waterfall lies roughly 0.6 to 0.8 dB after that of BP. With 100 frames per
point this is a rough figure.

The next table gives the frame errors at 3.0 dB of the model at other LLR scales and
offsets (`accuracy.py --sweep`, the same 100 frames) and of a floating-point layered
min-sum decoder with full 64-entry messages (`bp_ref.py --minsum`, 100 other frames of
seed family 2). BP has no errors on either set.

.. list-table::
   :header-rows: 1

   * - Decoder
     - LLR scale
     - Offset
     - Errors in 100
   * - Model
     - 8
     - 0 / 2 / 6
     - 46 / 81 / 100
   * - Model
     - 4
     - 0
     - 51
   * - Model
     - 2
     - 0 / 2 / 6
     - 54 / 100 / 100
   * - Model
     - 1
     - 0
     - 81
   * - Min-sum, check outputs unscaled
     - float
     - none
     - 100
   * - Min-sum, check outputs x 0.6
     - float
     - none
     - 6

The loss comes from the max-log approximation of Section III of the low-memory EMS paper.
It is not a fault of the model, of the RTL (which matches the model bit for bit) or of
the code:

* A floating-point layered min-sum decoder with full q-entry messages, no truncation and
  no quantization (`bp_ref.py --minsum 1`) fails more frames than the model. Scaling its
  check outputs by 0.6 recovers most of the loss.
* The code has no 4-cycles (no two rows share more than one column), and BP decodes it.
* LLR scales of 1, 2 and 4, which saturate far fewer costs, decode no better than 8, so
  cost saturation is not the cause.
* A larger offset decodes worse. The offset raises only the compensation value, which
  makes a message more confident, while max-log overestimates the listed costs as well.

A weight-4 column adds three check messages to its channel message, against one for the
weight-2 columns of the test code, so the overestimation grows with the column weight.
The offset of this profile was not tuned. The decoding arithmetic has no correction of
listed costs, and adding one would change Sections 4 and 5 in both the model and the
RTL.
