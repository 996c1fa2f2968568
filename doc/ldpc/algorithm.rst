LDPC decoder algorithm
======================

The decoder runs layered min-sum with a scale and an offset on binary
quasi-cyclic LDPC codes whose parity-check matrix is loaded at run time.
Every step below is integer arithmetic, and the bit-exact model computes the
same integers. Signals are two's complement unless they are called unsigned.

Conventions
-----------

- x >> s is floor(x / 2^s), an arithmetic shift right.
- clip(x, a, b) is min(max(x, a), b).
- sat(x) is clip(x, -511, 511), the symmetric range of a 10-bit value.
- hard(x) is 1 when x < 0 and 0 otherwise.

Code description
----------------

H is an mb x nb array of Z x Z blocks. Each block is zero or the Z x Z
identity cyclically shifted by s (0 <= s < Z), whose row r has its one in
column (r + s) mod Z. A code is given by its descriptor (Z, nb, mb, p) and
its list of nonzero blocks, the entries, in layer order:

=============  =======================================================
quantity       range
=============  =======================================================
Z              1 .. 96 (the build's ``lanes``)
nb             2 .. 32 block columns
mb             1 .. 16 block rows (layers), mb < nb
kb             nb - mb information block columns
p              0 .. 3 punctured block columns, p < kb
entries        at most 128, each (column c < nb, shift s < Z, last)
layer degree   2 .. 24 entries, every column at most once a layer
=============  =======================================================

Layer l is the run of entries that the l-th entry with ``last`` set closes.
Every column must appear in at least one layer. The code has N = nb Z code
bits and K = kb Z information bits. Code bit j Z + t is bit t of block
column j, so the information bits are the first K code bits.

Soft input
----------

The input carries the (nb - p) Z values of columns p .. nb - 1 in order,
value (j - p) Z + t for bit t of column j. A soft value v is an 8-bit
two's-complement number in the turbo decoder's format, v = Q(8 L) with
L = ln(P(bit = 1) / P(bit = 0)), so a positive value favours a one.

The decoder works on the opposite sign, in which a positive value favours a
zero. The initial a-posteriori value of bit t of column j is

   L0[j][t] = -v    for j >= p,
   L0[j][t] = 0     for j < p (punctured).

Its range is -127 .. 128.

Layered min-sum
---------------

The decoder keeps an a-posteriori value A[j][t] (10 bits) per code bit and a
message R[e][r] (7 bits, -63 .. 63) per entry e and row r < Z. Before the
first iteration A = L0 and every R is zero. An iteration processes the
layers in table order, and a layer is processed as follows. Its entries are
e_0 .. e_(d-1) in table order, entry e_k having column c_k and shift s_k.

Read. For each entry k and each row r < Z:

   a_k[r]   = A[c_k][(r + s_k) mod Z]
   Q_k[r]   = sat(a_k[r] - R[e_k][r])
   m_k[r]   = min(abs(Q_k[r]), 63)
   sq_k[r]  = hard(Q_k[r])

For each row r the layer keeps the smallest magnitude min1, its position
idx, the second smallest min2 and the sign product S. They start at 63, 0,
63 and 0 and take the entries in order:

- if m_k < min1: min2 = min1, min1 = m_k, idx = k,
- else if m_k < min2: min2 = m_k,
- S = S xor sq_k.

Ties therefore keep the earlier position in idx and put the later value in
min2.

Write. For each entry k and each row r < Z:

   mag      = min2 if k = idx, else min1
   mag'     = max(((mag x scale) >> 4) - offset, 0)
   R_new    = -mag' if (S xor sq_k) = 1, else mag'
   A_new    = sat(Q_k[r] + R_new)

then R[e_k][r] = R_new and A[c_k][(r + s_k) mod Z] = A_new. Because a column
appears at most once in a layer, the writes of a layer never meet, and the
result does not depend on the order of the entries within the layer, only
on the order of the layers. ``scale`` is in sixteenths (1 .. 16) and
``offset`` is 0 .. 15, both per job. Since mag <= 63 and scale <= 16,
mag' <= 63.

Stop test and decisions
-----------------------

Two flags are kept per iteration:

- The parity of row r of layer l is the xor over the layer's entries of
  hard(a_k[r]), the values read. The iteration fails parity when any row
  r < Z of any layer has parity 1.
- A hard decision changes when hard(A_new) differs from hard(a_k[r]) for
  any entry and row r < Z.

An iteration that neither fails parity nor changes a decision leaves a
codeword: every check held on the values read, and no value changed sign
after it was read. With early stop set, decoding ends after the first such
iteration. Otherwise it ends after the iteration limit (1 .. 32).

The decoded information bits are b[j Z + t] = hard(A[j][t]) for j < kb
after the last iteration, in the stream's convention (1 favours a one). The
status reports the iterations run, EARLY_STOP when the test ended decoding
before the limit, and PARITY_OK when the last iteration run neither failed
parity nor changed a decision.

Number widths
-------------

============================  ======  =====================================
quantity                      bits    range
============================  ======  =====================================
soft input v                  8       -128 .. 127
a-posteriori A, Q             10      -511 .. 511 (sat)
message R                     7       -63 .. 63
magnitude m, min1, min2       6       0 .. 63
scale                         5       1 .. 16
offset                        4       0 .. 15
============================  ======  =====================================

Recommended setting
-------------------

The accuracy run (``make accuracy-ldpc``) measures the bit-exact model
against a floating-point layered sum-product decoder with the same layer
order. Its conditions are the rate-1/2 reference code at Z = 96, BPSK over
AWGN with bit 0 sent as +1, soft values quantized as the demodulator's
(v = clip(round(8 L), -128, 127)), 8 iterations, early stop off and 1,000
frames a point. The floating-point decoder gets the unquantized L, and
Eb/N0 counts the K information bits against the (nb - p) Z bits sent. A
frame is in error when any of its information bits is wrong.

We chose the setting with a sweep of scale 10 .. 16 against offset
0 .. 4 on the rate-1/2 code, 200 frames at each of 1.75 and 2.0 dB. Scale
16 with offset 3 had the fewest frame errors (20 of 400). Scale 15 with
offset 1, scale 16 with offset 2 and scale 14 with offset 0 came within the
spread of the sweep (21 to 24), while scales of 12 and below, and scale 16
without an offset, lost clearly. The recommended setting is therefore scale
16 and offset 3 (CTX_MINSUM = 0x0310).

With that setting the run gave the following Eb/N0 at 1 % frame error rate,
interpolated log-linearly between the two points around it (0.125 dB
apart):

=========  ===============  ==============  =======  ===============
code       bit-exact model  floating point  gap      target
=========  ===============  ==============  =======  ===============
rate 1/2   1.99 dB          1.90 dB         0.09 dB  at most 0.3 dB
rate 5/6   3.58 dB          3.55 dB         0.03 dB  reported only
=========  ===============  ==============  =======  ===============

Entry order
-----------

The order of entries within a layer does not change the result, but it sets
how long the scheduler waits for a column that the previous layer of the
same frame has not yet written back (microarchitecture specification,
Scheduler). Software should put first in each layer the columns that the
next layer shares, and last the columns that the previous layer shares.
The reference codes are written in that order.
