Algorithm and fixed-point specification
=======================================

Glenrock-CTC decodes a double-binary circular turbo code built from two
copies of one 8-state recursive systematic constituent code and an
almost-regular permutation (ARP) of period 4. This note fixes every
arithmetic step that the RTL and the reference model must share, so that
they agree bit for bit. The MAP equations, the radix-2x2 ACS unit and its
traceback unit follow the reference paper "Low-Power Traceback MAP Decoding
for Double-Binary Convolutional Turbo Decoder" (Sections II to IV). We use
its radix-2x2 pair.

Throughout, a block has N couples, couple k carries the two information bits
(A\ :sub:`k`, B\ :sub:`k`) = (x1, x2), and the symbol z = 2 x1 + x2 names the
four inputs 00, 01, 10 and 11. ``W`` is the number of SISO windows in the
build (8 for the payload build, 16 for the gateway build) and N\ :sub:`max`
is 4,096.

Constituent code
----------------

The encoder state is three bits (s1, s2, s3), numbered s = 4 s1 + 2 s2 + s3.
One couple moves the state as follows (all sums modulo 2)::

   u   = A + B + f1 s1 + f2 s2 + f3 s3
   s1' = u
   s2' = s1 + b2 B
   s3' = s2 + b3 B
   Y   = y0 u + y1 s1 + y2 s2 + y3 s3
   W   = w0 u + w1 s1 + w2 s2 + w3 s3

The taps are build parameters (fields ``code_fb``, ``code_b``, ``code_y`` and
``code_w`` of the configuration struct). The defaults are:

============  ==================  ==============================
tap set       default             polynomial
============  ==================  ==============================
f1 f2 f3      1 0 1               feedback 1 + D + D\ :sup:`3`
b2 b3         1 1                 B also enters s2 and s3
y0 y1 y2 y3   1 0 1 1             Y = 1 + D\ :sup:`2` + D\ :sup:`3`
w0 w1 w2 w3   1 0 0 1             W = 1 + D\ :sup:`3`
============  ==================  ==============================

With the default taps the transitions (next state, Y, W) are:

=====  ==========  ==========  ==========  ==========
state  z = 00      z = 01      z = 10      z = 11
=====  ==========  ==========  ==========  ==========
0      0, 0, 0     7, 1, 1     4, 1, 1     3, 0, 0
1      4, 0, 0     3, 1, 1     0, 1, 1     7, 0, 0
2      1, 1, 0     6, 0, 1     5, 0, 1     2, 1, 0
3      5, 1, 0     2, 0, 1     1, 0, 1     6, 1, 0
4      6, 1, 1     1, 0, 0     2, 0, 0     5, 1, 1
5      2, 1, 1     5, 0, 0     6, 0, 0     1, 1, 1
6      7, 0, 1     0, 1, 0     3, 1, 0     4, 0, 1
7      3, 0, 1     4, 1, 0     7, 1, 0     0, 0, 1
=====  ==========  ==========  ==========  ==========

A tap set is usable only if f3 = 1 (so every state has exactly one
predecessor per input), the four input vectors map to four different next
states, and every state reaches every state in two couples. The modulo bound
below relies on the last property. The package checks all three at
elaboration.

Code period and circulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let M be the state map with A = B = 0. Its period P is the smallest P > 0
with M\ :sup:`P` = I. For the default taps P = 7. A block length N is legal
only if N mod P != 0, because only then is I + M\ :sup:`N` invertible and a
circulation state exists.

Each constituent encoder first encodes the block from state 0 and records the
final state S\ :sub:`N`. The circulation state is
S\ :sub:`c` = (I + M\ :sup:`N`)\ :sup:`-1` S\ :sub:`N`. The encoder then
encodes the block again from S\ :sub:`c`, ends in S\ :sub:`c`, and emits the
parities of this second pass. For the default taps S\ :sub:`c` comes from
the table below, indexed by N mod 7 and S\ :sub:`N`.

=========  ===============================
N mod 7    S\ :sub:`c` for S\ :sub:`N` = 0 .. 7
=========  ===============================
1          0 6 4 2 7 1 3 5
2          0 3 7 4 5 6 2 1
3          0 5 3 6 2 7 1 4
4          0 4 1 5 6 2 7 3
5          0 2 5 7 1 3 4 6
6          0 7 6 1 3 4 5 2
=========  ===============================

For other taps the RTL derives the same table from the taps by a constant
function, and the model solves the linear system.

Interleaver
-----------

The second constituent encoder sees the couples in interleaved order. The
couple at interleaved position j (j = 0 .. N-1) is the natural couple
pi(j), with

   pi(j) = (P0 j + Q(j mod 4) + 1) mod N,

   Q(0) = 0,  Q(1) = N/2 + P1,  Q(2) = P2,  Q(3) = N/2 + P3.

At every even j the couple is swapped: the second encoder takes
(B\ :sub:`pi(j)`, A\ :sub:`pi(j)`) instead of (A, B). Every field that is
indexed by the couple's two bits is swapped with it, in the decoder too (the
values for z = 01 and z = 10 and the two decision bits).

The job supplies P0 to P3. The permutation rule is:

- 1 <= P0 < N and gcd(P0, N) = 1.
- 0 <= P1, P2, P3 < N.
- The four residues c(r) = (P0 r + Q(r) + 1) mod 4, r = 0 .. 3, are all
  different.

Because N is a multiple of 4 and P0 is coprime with N, the positions
j = 4t + r of one residue class r map onto all N/4 couples whose index is
congruent to c(r) modulo 4, so the rule is necessary and sufficient for pi to
be a permutation.

Worked example: N = 24, P0 = 5, P1 = 2, P2 = 0, P3 = 2 gives Q = (0, 14, 0,
14), c = (1, 0, 3, 2) and

====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
j     0   1   2   3   4   5   6   7   8   9   10  11
pi    1   20  11  6   21  16  7   2   17  12  3   22
j     12  13  14  15  16  17  18  19  20  21  22  23
pi    13  8   23  18  9   4   19  14  5   0   15  10
====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The couples at j = 0, 2, .. 22 are swapped.

Codeword, puncturing and soft input
-----------------------------------

The mother codeword has six bits a couple. Position p = 6k + i carries, for
i = 0 .. 5: A\ :sub:`k`, B\ :sub:`k`, Y1\ :sub:`k`, W1\ :sub:`k`,
Y2\ :sub:`k`, W2\ :sub:`k`. Y1 and W1 are the first encoder's parities at
natural time k. Y2 and W2 are the second encoder's parities at interleaved
time k (so they belong to couple pi(k), but are sent with couple k).

The job's puncture mask has ``mask_len`` = M positions (1 to 32). Position p
is sent exactly when bit (p mod M) of the mask is 1, and positions are sent
in increasing p. The number of sent values is

   K = floor(6N / M) popcount(mask[M-1:0]) + popcount(mask[(6N mod M)-1:0]).

An all-zero mask gives K = 0. Rate 1/2 (four sent values a couple) is, for
example, M = 12 with mask ``0x5D7``: A, B, Y1 and Y2 of every couple.

A soft value is an 8-bit two's-complement number v = Q(8 L), where
L = ln(P(bit = 1) / P(bit = 0)) in nats, so the LSB weighs 1/8 nat and a
positive value favours a one. The quantizer is the demodulator's. Every value
in -128 .. 127 is accepted. A punctured position gets v = 0.

Decoder data
------------

The decoder alternates two half-iteration types. The natural half
(constituent decoder 1) runs over the couples in natural order with the soft
values A, B, Y1 and W1. The interleaved half (constituent decoder 2) runs
over interleaved positions j with Y2\ :sub:`j`, W2\ :sub:`j` and no
systematic values of its own.

Exchange word
~~~~~~~~~~~~~

The two halves talk through a 32-bit exchange word per natural couple, held
in natural orientation:

=========  ======  ==============================================
bits       field   meaning
=========  ======  ==============================================
9:0        v01     signed value for z = 01
19:10      v10     signed value for z = 10
29:20      v11     signed value for z = 11
31:30      dec     hard decision {x1, x2} of the half that wrote it
=========  ======  ==============================================

The value for z = 00 is zero by definition. The natural half writes
``sat10(e'(z) + in(z))``, the scaled extrinsic with the intrinsic value
folded in. The interleaved half writes ``sat10(e'(z))``. Here
``sat10`` saturates to -512 .. 511 and in(z) = x1 v\ :sub:`A` +
x2 v\ :sub:`B` (in(01) = v\ :sub:`B`, in(10) = v\ :sub:`A`,
in(11) = v\ :sub:`A` + v\ :sub:`B`).

A half reads the word of each couple before it writes it. The a-priori value
apr(z) of a couple is the word's value field for z, with apr(00) = 0. In the
interleaved half the word read at pi(j) is swapped at even j before use (v01
and v10 exchange places, and so do the two decision bits) and the word
written is swapped back. In the first half of a job every word read is
replaced by zero (all values and the decision).

Branch metrics
~~~~~~~~~~~~~~

For couple k, a transition from state s with input z = (x1, x2) has the
parity bits (y, w) of the code table, and

- natural half:
  gamma(s, z) = apr(z) + x1 v\ :sub:`A` + x2 v\ :sub:`B` + y v\ :sub:`Y1` + w v\ :sub:`W1`
- interleaved half (after the swap):
  gamma(s, z) = apr(z) + y v\ :sub:`Y2` + w v\ :sub:`W2`

gamma is an exact integer in -1,024 .. 1,019 and is held in 11 bits. Over
the 32 transitions of one couple, gamma spans at most D = 1,535.

State metrics and the modulo rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

State metrics are 14-bit words in modulo 2\ :sup:`14` arithmetic and are
never normalized. gamma enters sign-extended to 14 bits. A metric
difference x - y is computed modulo 2\ :sup:`14` and read as a signed
14-bit number, written d(x, y). The bound below keeps every difference that
the decoder reads inside -8,191 .. 8,191, so d equals the true difference.

The max* operator is

   max*(x, y) = (d(x, y) >= 0 ? x : y) + lut(abs(d(x, y)))

in modulo arithmetic, where lut is the correction table for log-MAP and zero
for max-log-MAP. The job selects the algorithm, and the choice applies to
every max* of the job, the LLR tree included.

Correction table
~~~~~~~~~~~~~~~~

lut(n) = round(8 ln(1 + exp(-n/8))), an entry per n:

=========  ======
n          lut(n)
=========  ======
0          6
1 to 2     5
3 to 4     4
5 to 8     3
9 to 12    2
13 to 21   1
22 and up  0
=========  ======

Hardware indexes the table with the low five bits of n and forces zero when
any higher bit is set.

Radix-2x2 ACS
~~~~~~~~~~~~~

Both recursions use the same radix-2x2 unit (reference paper, Section IV,
Fig. 3). The four candidates are ordered by input z. For the backward
recursion at state s and couple k::

   m(z)   = beta[k+1](next(s, z)) + gamma[k](s, z)        z = 0 .. 3
   d0     = d(m(0), m(1))      a = max*(m(0), m(1))
   d1     = d(m(2), m(3))      b = max*(m(2), m(3))
   d2     = d(a, b)            beta[k](s) = max*(a, b)

For the forward recursion at state s' the candidates are
p(z) = alpha[k](prev(s', z)) + gamma[k](prev(s', z), z), with the same tree,
and alpha[k+1](s') is the result. prev(s', z) is the unique state that
reaches s' under input z.

Traceback
~~~~~~~~~

The traceback pair is state 0 and state t, the smallest state whose four
successors differ from those of state 0 (t = 2 for the default taps). Their
successor sets are disjoint and cover all eight states. For every couple the
backward recursion stores six difference metrics: (d0, d1, d2) of state 0
and of state t, 84 bits.

Two traceback units (reference paper, Section IV, Fig. 4) rebuild
beta[k+1] from beta[k] of states 0 and t and the stored differences of
couple k. With o = beta[k](s)::

   if d2 >= 0:  a = o - lut(|d2|),  b = a - d2
   else:        b = o - lut(|d2|),  a = b + d2
   if d0 >= 0:  m(0) = a - lut(|d0|),  m(1) = m(0) - d0
   else:        m(1) = a - lut(|d0|),  m(0) = m(1) + d0
   if d1 >= 0:  m(2) = b - lut(|d1|),  m(3) = m(2) - d1
   else:        m(3) = b - lut(|d1|),  m(2) = m(3) + d1
   beta[k+1](next(s, z)) = m(z) - gamma[k](s, z)

All in modulo 2\ :sup:`14`. The rebuilt metrics equal those of the backward
recursion bit for bit, including across the modulo wrap, because every step
inverts the corresponding step of the ACS with the same sign decision. This
is the invariant on which correctness rests. The values m(z) are the
gamma + beta sums that the LLR unit reuses (reference paper, Section IV).

A-posteriori values, extrinsic and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For couple k the LLR unit works on metrics normalized to state 0 as exact
integers::

   an(s) = d(alpha[k](s), alpha[k](0))
   bn(s) = d(beta[k+1](s), beta[k+1](0))
   t(s, z) = an(s) + gamma[k](s, z) + bn(next(s, z))

For each z the eight terms t(0, z) .. t(7, z) are merged by a fixed max*
tree: (0, 1), (2, 3), (4, 5), (6, 7), then the pairs of those results in the
same order, then the last pair. Here max*(x, y) = max(x, y) +
lut(min(abs(x - y), 22)) on exact integers. The tree result is T(z) and the
a-posteriori value is apo(z) = T(z) - T(0) for z = 1, 2, 3.

The extrinsic value is

- natural half: e(z) = apo(z) - apr(z) - in(z)
- interleaved half: e(z) = apo(z) - apr(z)

and the job's scale s (1 to 16, in sixteenths) gives
e'(z) = floor((s e(z) + 8) / 16). The word written is the one given under
Exchange word above.

The hard decision is the z with the largest value among apo(00) = 0,
apo(01), apo(10) and apo(11). A tie goes to the smallest z. In the
interleaved half the decision is swapped back to natural orientation at even
j before it is written.

Each half also compares its decision of every couple with the decision bits
of the word it read (after the swap) and raises the window's mismatch flag on
any difference.

Modulo bound
~~~~~~~~~~~~

Fourteen bits are enough. Let D = 1,535 be the largest gamma spread of a
couple and c = 6 the largest correction.

1. Boundary values enter normalized to state 0 and saturated to 12 bits, so
   an initial vector spans at most S0 = 4,095.
2. One step of either recursion widens the span by at most D + 2c, because
   every result lies between the best candidate and the best candidate plus
   two corrections.
3. Two or more steps after an initial vector the span is at most
   2D + 4c = 3,094, because every state reaches the best state of two steps
   later (code condition above), so no state falls further behind.
4. Hence a metric vector never spans more than S0 + D + 2c = 5,642.
5. The differences the ACS reads (between candidates, and between a and b)
   are at most the span plus D + c, that is 7,183, below 8,191.
6. In the LLR unit an(s) and bn(s) are within 5,642 and t within 12,308, so
   apo fits 16 bits and the scaled extrinsic before saturation fits 17 bits.
   The traceback sums m(z) - beta[k+1](0) are within 7,177, so the LLR unit
   may normalize them modulo 2\ :sup:`14` as well.

Schedule
--------

Windows and sub-windows
~~~~~~~~~~~~~~~~~~~~~~~

A job sets its window count W\ :sub:`job` (1 to W). The window length is
L = 4 ceil(N / (4 W\ :sub:`job`)), the effective count is
W\ :sub:`eff` = ceil(N / L), and the last window has
L\ :sub:`last` = N - (W\ :sub:`eff` - 1) L couples. Window w covers positions
[wL, wL + L\ :sub:`w`) of its half's order (natural positions k or
interleaved positions j). Every memory banked by window is N\ :sub:`max` / W
couples deep, so a job is legal only if L <= N\ :sub:`max` / W.

A window of length L\ :sub:`w` is cut into S = ceil(L\ :sub:`w` / 32)
sub-windows. The first has f = L\ :sub:`w` - 32 (S - 1) couples and the
others 32. All lengths are multiples of 4.

Inside a window the backward recursion runs over one sub-window at a time,
sub-windows in increasing order, each from its last couple down to its first.
The forward recursion runs over the window in increasing order without a
break. The traceback and the LLR of sub-window s follow the backward
recursion of sub-window s, in increasing order.

Boundary values
~~~~~~~~~~~~~~~

A recursion starts from a stored vector, normalized to state 0 and saturated
to 12 bits: stored(s) = sat12(d(x(s), x(0))). Halves are numbered
h = 0 .. 2I - 1. Even halves are natural and odd halves interleaved, so
h and h - 2 belong to the same constituent decoder. For h >= 2:

- Window w starts its forward recursion from alpha at the end of window
  w - 1 in half h - 2. Window 0 takes the end of window W\ :sub:`eff` - 1
  (circular wrap).
- The backward recursion of a sub-window other than the window's last starts
  from beta at the first couple of the next sub-window of the same window in
  half h - 2.
- The backward recursion of the window's last sub-window starts from beta at
  the first couple of window w + 1 in half h - 2. Window W\ :sub:`eff` - 1
  takes window 0 (circular wrap).

In halves 0 and 1 every starting vector is zero.

Halves and early stop
---------------------

A job with I iterations runs halves 0 .. 2I - 1. Every half writes the
decision of each couple, in natural orientation, to the decision memory.

If the job enables early stop, the stop test runs after every natural half
h >= 2. It passes when no window raised its mismatch flag in half h (every
decision equals the one written by half h - 1) and, when the job selects a
CRC, the CRC of half h's decisions checks. On a pass the job ends with the
decisions of half h and reports h + 1 halves run. Otherwise the job runs all
2I halves and ends with the decisions of half 2I - 1.

CRC
~~~

The decoded block is the bit string b\ :sub:`2k` = A\ :sub:`k`,
b\ :sub:`2k+1` = B\ :sub:`k`, k = 0 .. N-1. A job selects no CRC, CRC-16
(generator 0x1021, x\ :sup:`16` + x\ :sup:`12` + x\ :sup:`5` + 1) or CRC-32
(generator 0x04C11DB7, the polynomial of IEEE 802.3, without the reflection
and final inversion of its frame check sequence). The c-bit register starts at all ones
and takes the bits in order, most significant register bit first::

   for each bit b:  f = b xor R[c-1];  R = (R << 1) mod 2^c;  if f: R = R xor G

There is no final inversion. The last c bits of the block carry the CRC,
R after the first 2N - c bits, R[c-1] first. The check passes when R is zero
after all 2N bits. The all-ones start makes an all-zero block fail.

Each window keeps its own register over the decisions of its couples in
natural order during a natural half. The register's value after an
interleaved half is not used. Window 0 starts at all ones and the
others at zero. The block remainder is the fold

   R = R\ :sub:`0`;  R = (R x\ :sup:`2 L_w`) mod G + R\ :sub:`w`  for w = 1 .. W\ :sub:`eff` - 1

which equals the register over the whole block. The job record carries
x\ :sup:`2L` mod G and x\ :sup:`2 L_last` mod G.

Output
------

The decoded bits b\ :sub:`0` .. b\ :sub:`2N-1` of the final decisions leave
in order. The status word reports the CRC check of these bits, computed again
by the output stage.

Job legality
------------

A job is rejected with CONFIG_ERROR when any of these holds:

- N < 16, N > 4,096 or N not a multiple of 4.
- N mod P = 0 (P = 7 for the default taps).
- P0 to P3 break the permutation rule.
- Iterations outside 1 to 16, scale outside 1 to 16, mask length outside 1
  to 32, window count outside 1 to W, or CRC mode 3.
- L > N\ :sub:`max` / W.
- Re-encoding requested in a build without an encoder.

A rejected job consumes no input, produces no decoded or encoded output, and
posts its status in order (see the interface specification).
