Demodulator algorithm
=====================

Every step below is integer arithmetic, and the bit-exact model computes the
same integers. Signals are two's complement unless they are called unsigned.

Conventions
-----------

- round(x / 2^s) for an integer x and s >= 1 is floor((x + 2^(s-1)) / 2^s),
  that is, halves are rounded up. In hardware it is an add and an arithmetic
  shift right.
- x >> s is floor(x / 2^s), an arithmetic shift right.
- sat_w(x) clips x to -2^(w-1) .. 2^(w-1) - 1.
- Phases and frequencies are in cycles. A phase of 16 bits wraps modulo 1
  cycle (2^16).

Matched filter
--------------

Each carrier's input samples x[n] (16 bits a rail) pass through one
33-tap filter with symmetric coefficients c[0] .. c[16] (16 bits, signed,
MF_COEF). Tap k uses c[k] for k <= 16 and c[32 - k] above, so c[16] is
the centre tap. For each rail,

   acc[n] = sum over k = 0 .. 32 of h[k] x[n - k],

exactly, with x[m] = 0 for every m below 0, that is, before the carrier's
first sample after reset. The output is

   y[n] = sat_12(round(acc[n] / 2^S)),   S = 10 + MF_SHIFT.

Output n is centred on input n - 16 (MfDelay). The filter runs on every
sample of every carrier. A carrier whose RATE_ERROR bit has been set has
unspecified outputs until reset.

Filtered samples are 12 bits a rail. In the ring buffer, word w of a carrier
holds samples 2w (even) and 2w + 1 (odd).

Acquisition
-----------

The acquisition engine searches one burst's region at a time. It correlates
the filtered samples with the burst's preamble at every sample offset of the
window, combines the segments of 8 symbols into a metric that adds the
products of neighbouring segments to their energies, takes the highest peak
and compares it with the carrier's noise floor. For a detected burst it
then estimates the timing fraction, the frequency, the phase and the
amplitude from the correlations at the peak. Every quantity below is an
exact integer, and no step overflows the widths given, so the model can use
unbounded integers throughout.

We write c for the request's centre, H for its half-window, G for its
segment count and P = 8G for the preamble length. x[n] = (xI[n], xQ[n]) is
filtered sample n of the request's carrier, 12 bits a rail, as written to the
ring. Indices are taken modulo 2^32.

Preamble symbols
~~~~~~~~~~~~~~~~

Symbol p (0 .. P - 1) of the request's preamble has the two bits of
PRE_SYM at position p. Its rails are aI[p] = 1 - 2 b0 and aQ[p] = 1 - 2 b1,
where b0 is the I bit and b1 the Q bit, so a clear bit means +1. Symbol p is
expected at filtered sample c + 2p.

Correlation and metric
~~~~~~~~~~~~~~~~~~~~~~

For a sample offset t the correlation of segment g (0 .. G - 1) is

   tI[p] = aI[p] xI[n] + aQ[p] xQ[n],   tQ[p] = aI[p] xQ[n] - aQ[p] xI[n],   n = c + t + 2p,

   CI_g(t) = sum of tI[p],   CQ_g(t) = sum of tQ[p],   p = 8g .. 8g + 7,

that is, C_g(t) = sum of x[c + t + 2p] conj(a[p]) over the segment. Each rail
of C_g lies in -32,768 .. 32,768 (17 bits), and abs(C_g) is at most 2^15.
The estimates use C_g at this width. The metric uses it rounded to 12 bits a
rail,

   BI_g(t) = (CI_g(t) + 16) >> 5,   BQ_g(t) = (CQ_g(t) + 16) >> 5,

so each rail of B_g lies in -1,024 .. 1,024 and BI_g^2 + BQ_g^2 is below
2^20 + 2^11. The energy of offset t and the products of neighbouring
segments are

   E(t) = 2^10 x sum over g = 0 .. G - 1 of BI_g(t)^2 + BQ_g(t)^2,

   ZI(t) = sum over g = 0 .. G - 2 of BI_(g+1)(t) BI_g(t) + BQ_(g+1)(t) BQ_g(t),
   ZQ(t) = sum over g = 0 .. G - 2 of BQ_(g+1)(t) BI_g(t) - BI_(g+1)(t) BQ_g(t),

that is, Z(t) = sum of B_(g+1)(t) conj(B_g(t)). E is a multiple of 2^10
below 2^33 + 2^24, and each rail of Z lies within 7 x (2^20 + 2^11). With U
and W the larger and the smaller of abs(ZI(t)) and abs(ZQ(t)), the magnitude
of Z is taken as

   Y(t) = max(U, U - (U >> 3) + (W >> 1)),

which lies between 0.970 abs(Z(t)) - 1 and 1.008 abs(Z(t)) + 1. The metric of
offset t is

   M(t) = (E(t) + 2^11 Y(t)) >> 3,

a multiple of 2^7 below 2^32, reported in 32 bits unsigned. It is
11 x 2^28 when every segment has one rail at 2^15 or -2^15 and all are in
one phase. The engine computes E(t) and M(t) for t = -2H - 1 .. 2H + 1,
every sample offset of the window and one beyond each end.

E + 2 abs(Z) is the largest value of E + 2 Re(Z e^(-j 2 pi f)) over f,
which is abs(sum of C_g e^(-j 2 pi g f))^2 without the products of segments
two or more apart. The metric therefore adds neighbouring segments
coherently at any frequency offset, without a frequency search, where E
alone combines them noncoherently. Against E alone it lowers the
preamble's own sidelobes relative to the peak and gives the peak more
margin over the noise (see Detection).

Peak search
~~~~~~~~~~~

The peak offset T is the smallest t in -2H .. 2H at which M(t) is largest,
so the earliest of equal peaks wins. The offsets -2H - 1 and 2H + 1 never
win, and serve only as neighbours. We write M0 = M(T), Mm = M(T - 1) and
Mp = M(T + 1).

Detection
~~~~~~~~~

With the carrier's noise floor N (below) and the THRESHOLD register R, both
as they are in the cycle the request is taken, the burst is detected when

   M0 x 2^17 > R x N x P.

The comparison is exact, with 49 bits on the left and 55 on the right.
With a floor of zero every region whose highest metric is above zero is
detected, so software must let the floor settle, or write it, before it
plans bursts on a carrier.

On white noise through the matched filter, the filtered samples one symbol
apart are uncorrelated, so the segments are independent and E(t) / 4 has a
mean of P N / 512 for a settled floor. The test is
512 M0 / (P N) > R / 256, so R is the threshold in units of that mean, with
8 fraction bits. Z has a magnitude on noise too, and the mean of M on noise
is about 0.89, 0.85 and 0.78 times P N / 512 at G = 2, 4 and 8. Its
distribution has no closed form, and a window adds 4H + 1 correlated
offsets, so the setting comes from simulation of the model.

For P = 32 and H = 8 we recommend R = 1,152 (4.5 times the mean noise
energy). With the floor averaged at NOISE_SHIFT 10 ahead of each region, at
Es/N0 = 1 dB and over the offsets of the requirements, the model gives the
figures below, measured by
``python3 dv/demod/model/detection.py --seed S --trials T``:

=================================  ==================  ==================
figure                             S = 7               S = 2026
=================================  ==================  ==================
bursts and noise-only windows (T)  100,000 each        10,000 each
missed, off-peak counted           5.2e-4              3.0e-4
below the threshold                43                  3
detected more than 1 sample off    9                   0
false detections                   5.3e-4              5.0e-4
settings meeting both at 1e-3      1,104 .. 1,264      1,120 .. 1,264
=================================  ==================  ==================

A burst found more than one sample from its true start counts as missed,
because it would deliver wrong soft values under a good status. The setting
was chosen on seed 7, and seed 2026 is the sample of the accuracy run. An
averaged floor carries its own noise, about 6 % rms at NOISE_SHIFT = 8 and
half that for every two steps more, and the threshold moves with it, so we
recommend NOISE_SHIFT of 10 or more where the detection figures matter.

The metric rounds the correlations to 12 bits a rail because detection
needs no more. At the lowest power of the 24 dB range a rail of C_g carries
about 150 LSBs rms of noise, and rounding off five bits adds 9 LSBs rms, or
0.4 % of the noise power. The floor N is measured on full-width samples, so
this power lifts the metric of noise against the threshold by about as
much. The same trials with fewer or more bits dropped (``detection.py
--seed 7 --trials 100000 --corr-shift K``) give:

==================  ========  ========  ================================
K (rail width)      missed    false     settings meeting both at 1e-3
==================  ========  ========  ================================
0 (17 bits)         5.0e-4    5.2e-4    1,104 .. 1,264
5 (12 bits)         5.2e-4    5.3e-4    1,104 .. 1,264
6 (11 bits)         5.2e-4    5.4e-4    1,120 .. 1,264
7 (10 bits)         4.8e-4    6.1e-4    1,120 .. 1,264
==================  ========  ========  ================================

At 12 bits only trials that lie on the threshold change (six bursts and
seven noise windows of 100,000 each, in both directions), and the settings
that meet both targets are those of the full width. With more bits dropped
the false detections rise and the lowest good setting moves up, so we keep
one bit of margin at 12 bits.

With E alone as the metric (M = E >> 2), ``make accuracy-demod`` found 4 of
10,000 bursts 10 to 30 samples from their start, and missed 1.2e-3 with
those counted. Away from its start, a burst's own symbols (the shifted
preamble and the data) reach the correlators as further noise of the
signal's power, so at Es/N0 = 1 dB the metric there is about 2.3 times that
of noise alone, and 8-symbol segments combined by energy leave the preamble
higher sidelobes than one correlation over the whole preamble would. A peak
lowered by the noise was then overtaken, mostly at an offset after the
start that reads the data. The segments of the true peak agree in phase and
those of the sidelobes and the data do not, so the neighbour
products raise the peak against both.

Timing estimate
~~~~~~~~~~~~~~~

The timing fraction comes from a parabola through the three metrics around
the peak. With

   n = Mp - Mm,   D = 2 M0 - Mm - Mp,

the offset in 2^-16 sample is d = 0 when n = 0, and otherwise d = q when
n > 0 and d = -q when n < 0, with

   q = 2^15 when D <= abs(n),   q = floor(abs(n) x 2^15 / D) when D > abs(n).

Inside the window D is at least abs(n). At its edges the neighbour beyond the
window can be higher than the peak, and then q = 2^15 moves the estimate
half a sample towards it. The result is

   position + fraction / 2^16 = c + T + d / 2^16,

with fraction in 0 .. 65,535 and position taken modulo 2^32. For example
T = 0 and d = -100 give position c - 1 and fraction 65,436.

Correlations at the estimated timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The preamble's intersymbol interference differs from segment to segment
when the peak sample is off the true timing, and it biases the angles
below. The frequency and phase therefore use segment correlations moved
towards the higher neighbour by m / 16 of a sample, with side = 1 when
n > 0 and side = -1 when n < 0, and

   m = 0 when n = 0,   m = 8 when n != 0 and D <= 0,
   m = min(8, floor((16 abs(n) + D) / (2 D))) otherwise,

so m is 16 abs(d) / 2^16 rounded to the nearest integer and limited to 8.
For each segment and rail,

   C'_g = ((16 - m) C_g(T) + m C_g(T + side) + 8) >> 4,

which stays within 17 bits. C_g(T + side) is always among the computed
correlations, because the neighbours of every offset of the window are.

Angles
~~~~~~

The frequency and phase come from the angles of two vectors. The angle
vec(X, Y) of an integer vector, in 2^-24 cycle, 0 .. 2^24 - 1, is the result
of this CORDIC:

1. If X and Y are both zero the angle is zero.
2. If X < 0, (X, Y) becomes (-X, -Y) and z starts at 2^23. Otherwise z
   starts at 0.
3. With b the bit length of max(abs(X), abs(Y)), that is
   2^(b-1) <= max < 2^b, the vector is brought to 22 bits:
   x = X >> (b - 22) and y = Y >> (b - 22) when b > 22, and
   x = X x 2^(22-b), y = Y x 2^(22-b) otherwise.
4. For i = 0 .. 14, with the x and y of the previous step on the right:
   when y >= 0, x = x + (y >> i), y = y - (x >> i), z = z + A[i];
   when y < 0, x = x - (y >> i), y = y + (x >> i), z = z - A[i].
5. The angle is z modulo 2^24.

x and y stay within 25 bits. The table holds A[i] = round(2^24 atan(2^-i) /
(2 pi)):

==  =========  ==  =========  ==  =========
i   A[i]       i   A[i]       i   A[i]
==  =========  ==  =========  ==  =========
0   2,097,152  5   83,416     10  2,608
1   1,238,021  6   41,718     11  1,304
2   654,136    7   20,860     12  652
3   332,050    8   10,430     13  326
4   166,669    9   5,215      14  163
==  =========  ==  =========  ==  =========

Frequency
~~~~~~~~~

Consecutive segments are 8 symbols apart, so the angle of

   RI = sum over g = 0 .. G - 2 of CI'_(g+1) CI'_g + CQ'_(g+1) CQ'_g,
   RQ = sum over g = 0 .. G - 2 of CQ'_(g+1) CI'_g - CI'_(g+1) CQ'_g

is eight times the rotation per symbol. With r = vec(RI, RQ)
read as a signed value (r - 2^24 when r >= 2^23), so that r lies in
-2^23 .. 2^23 - 1,

   freq = (r + 2^10) >> 11,

in 2^-16 cycle a symbol, -4,096 .. 4,096. Offsets beyond +-6.25 % of the
symbol rate alias.

Phase
~~~~~

Each segment is turned back by its share of the frequency and the segments
are summed. Segment g is rotated by k_g / 256 cycle, with

   k_g = ((g r + 2^15) >> 16) mod 256,

using the table CS[k] = round(16384 cos(2 pi k / 256)) and
SN[k] = CS[(k - 64) mod 256]:

   SI = sum over g of CI'_g CS[k_g] + CQ'_g SN[k_g],
   SQ = sum over g of CQ'_g CS[k_g] - CI'_g SN[k_g].

The correlation of segment g is centred on symbol 8g + 3.5, so with
s = vec(SI, SQ) the phase at symbol 0 is

   phase = ((16 s - 7 r + 2^11) >> 12) mod 2^16.

CS[k] for k = 0 .. 64 is listed below. The rest follows from
CS[128 - k] = -CS[k] and CS[256 - k] = CS[k], and no entry lies halfway
between integers, so the symmetric forms round identically.

::

  16384 16379 16364 16340 16305 16261 16207 16143 16069 15986 15893 15791 15679
  15557 15426 15286 15137 14978 14811 14635 14449 14256 14053 13842 13623 13395
  13160 12916 12665 12406 12140 11866 11585 11297 11003 10702 10394 10080  9760
   9434  9102  8765  8423  8076  7723  7366  7005  6639  6270  5897  5520  5139
   4756  4370  3981  3590  3196  2801  2404  2006  1606  1205   804   402     0

The phase refers to the interpolated point c + T + side m / 16. It lies
within 1/32 of a sample of the fractional position, so the phase there
differs by at most freq / 64.

Amplitude and gain
~~~~~~~~~~~~~~~~~~

The amplitude uses the energy at the peak, E0 = E(T) >> 2, and not the
metric, because the metric's share from Z depends on the frequency offset
and on the magnitude rule. A noiseless burst of per-axis amplitude A
(symbols at (+-A, +-A) in filtered-sample LSBs) gives E0 = 64 G A^2 at the
exact timing. At the integer peak the energy is lower by the timing offset,
so the amplitude and gain start from

   V = E0 + floor(E0 x abs(d) / 2^17),

which scales E0 by 1 + abs(d) / 2^17, that is by one plus half the offset in
samples. With the root-raised-cosine filter of roll-off 0.25 this keeps the
amplitude of a clean burst within about 5 % over every timing and
frequency offset, where E0 alone reads up to 13 % low. For a detected burst
V is at least 256, because M0 >= 1 needs a nonzero B_g and so E(T) >= 2^10,
and it is below 2^32. The amplitude and the gain (2^20 / A) then follow
through a normalization and two tables. With b the
bit length of V,

   e = b - 8 when b is even, e = b - 7 when b is odd   (e is even, at most 24),
   i = (V + 2^(e-1)) >> e when e > 0, i = V x 2^(-e) otherwise   (64 .. 256),
   h = e / 2,

   amplitude = (SQR[i] x RG[G] + 2^(26-h)) >> (27 - h),
   gain = min(65,535, (RSQ[i] x SG[G] + 2^(8+h)) >> (9 + h)).

The tables over i = 64 .. 256 are SQR[i] = round(256 sqrt(i)) and
RSQ[i] = round(2^18 / sqrt(i)). No entry lies halfway, and in integers they
are SQR[i] = (isqrt(2^18 i) + 1) >> 1 and
RSQ[i] = (isqrt(floor(2^38 / i)) + 1) >> 1, with isqrt the integer square
root. The tables over G are RG[G] = round(2^16 / sqrt(G)) and
SG[G] = round(2^14 sqrt(G)):

=====  ======  ======
G      RG      SG
=====  ======  ======
2      46,341  23,170
3      37,837  28,378
4      32,768  32,768
5      29,309  36,636
6      26,755  40,132
7      24,770  43,348
8      23,170  46,341
=====  ======  ======

The gain is unsigned with 12 fraction bits, so it saturates for amplitudes
below 16 LSBs. Noise adds to E0, so at low Es/N0 the amplitude leans high
(about 5 % at Es/N0 = 1 dB) and the gain low.

Result
~~~~~~

=========  =================================  ================================
field      detected                           missed
=========  =================================  ================================
detected   1                                  0
position   integer part of c + T + d / 2^16   0
fraction   2^-16 sample                       0
freq       2^-16 cycle a symbol, signed       0
phase      2^-16 cycle at symbol 0            0
amplitude  filtered-sample LSBs a rail        0
gain       2^-12, unsigned, saturated         0
metric     M0                                 M0
=========  =================================  ================================

The carrier and slot are those of the request.

Noise floor
~~~~~~~~~~~

Each carrier has a 32-bit unsigned floor N with 8 fraction bits, in the
units of sample power, reset to zero. Every filtered sample of the carrier
that lies outside all pending extents (fsample_outside) updates it as

   u = xI^2 + xQ^2,   N = N + ((256 u - N) >> NOISE_SHIFT),

unless the carrier's NOISE_HOLD bit is set. The difference is signed and
the shift is arithmetic, so N moves towards 256 u by at least one LSB when
it is above, stays between its old value and 256 u, and never leaves
0 .. 2^32 - 1. A write to NOISE_FLOOR loads its value.

A sample on the filtered-sample port in cycle k is averaged at the end of
cycle k + 1, with the NOISE_HOLD bit and NOISE_SHIFT of cycle k + 1. A
write in cycle k + 1 wins over it, and because the write also sets
NOISE_HOLD, a sample in the write's own cycle is not averaged either.

Reading and latency
~~~~~~~~~~~~~~~~~~~

The engine takes one request at a time. It reads the P + 2H + 1 ring words
floor((c - 2H - 1) / 2) to floor((c + 2H + 1) / 2) + P - 1 in order, one a
cycle, starting the cycle after the request is taken. These hold every
sample that M(-2H - 1) .. M(2H + 1) use. The result follows at most 136
cycles after the first read for P = 64 and H = 16. A missed burst returns
as soon as its peak is known, without the estimates.

Tracking
--------

The tracker demodulates a found burst symbol by symbol from its first
preamble symbol to its last data symbol. For each symbol it interpolates the
filtered samples at the symbol point and at the mid-symbol point with a
cubic Lagrange interpolator whose weights already carry the burst's gain,
feeds both points to a Gardner timing error detector and a proportional and
integral timing loop, derotates the symbol point with a carrier NCO and
closes a second-order phase loop on it. The phase loop is data-aided on the
preamble and decision-directed on the data, where a QPSK reference can be
softened and an 8PSK phase error limited. The gain is the acquisition's and
stays constant over the burst.

Every quantity below is an exact integer. We write x[n] = (xI[n], xQ[n]) for
filtered sample n of the burst's carrier (12 bits a rail, as written to the
ring), P = 8 G for the preamble length with G the start's segment count, D
for the data symbol count and k = 0 .. P + D - 1 for the symbol number. The
shift values KP_T and KI_T are the TIMING_LOOP fields, and KP_P, KI_P,
LIMIT and SOFT the PHASE_LOOP fields, all read at every symbol. As
elsewhere, round(x / 2^s) rounds halves up, and we extend it to s <= 0 as
x 2^(-s), exactly.

Start
~~~~~

The state of symbol k is the integer sample n_k, the timing fraction mu_k
(24 bits unsigned, 2^-24 sample), the timing integrator i_k (16 bits signed,
2^-24 sample a symbol), the previous symbol point p_k (two rails of 16 bits),
the carrier phase phi_k (24 bits unsigned, 2^-24 cycle) and the carrier
frequency f_k (24 bits signed, 2^-24 cycle a symbol). From the start
(``trk_start_t``):

=========  ==============================================
state      initial value
=========  ==============================================
n_0        position
mu_0       fraction x 2^8
i_0        0
p_0        (0, 0)
phi_0      phase x 2^8
f_0        freq x 2^8, freq read as signed
=========  ==============================================

The gain g (16 bits unsigned, 2^-12), the modulation, the LLR scale, the tag
and the preamble symbols (the start's preamble index into the PRE_SYM table)
hold for the whole burst.

Samples of a symbol
~~~~~~~~~~~~~~~~~~~

Symbol k is interpolated at n_k + mu_k / 2^24 and its mid-symbol point one
sample earlier, at n_k - 1 + mu_k / 2^24. Together they use exactly the five
filtered samples x[n_k - 2] .. x[n_k + 2], and no others.

Interpolation
~~~~~~~~~~~~~

The weights come from a table of 129 rows over the timing fraction. With

   j = round(mu_k / 2^17)   (0 .. 128),

the weights are w_0 .. w_3 = W[j][0] .. W[j][3], and each is scaled by the
gain:

   v_i = round(w_i g / 2^12),   i = 0 .. 3.

Row j holds the Lagrange basis of the four points -1, 0, 1, 2 at u = j / 128,
in 2^-14:

   W[j][0] = round(-2^14 u (u - 1) (u - 2) / 6),
   W[j][1] = round( 2^14 (u + 1) (u - 1) (u - 2) / 2),
   W[j][2] = round(-2^14 (u + 1) u (u - 2) / 2),
   W[j][3] = round( 2^14 (u + 1) u (u - 1) / 6),

computed exactly in rational arithmetic with halves rounded up. Row 0 is
(0, 16384, 0, 0) and row 128 is (0, 0, 16384, 0). The weights lie in
-1,051 .. 16,384, the scaled weights v_i in 20 bits signed.

The symbol point c and the mid point m are, for each rail separately
(shown for I),

   cI = sat_16(round((v_0 xI[n - 1] + v_1 xI[n] + v_2 xI[n + 1] + v_3 xI[n + 2]) / 2^12)),
   mI = sat_16(round((v_0 xI[n - 2] + v_1 xI[n - 1] + v_2 xI[n] + v_3 xI[n + 1]) / 2^12)),

with n = n_k. Both carry the gain and two fraction bits, so a noiseless
QPSK symbol point lies near (+-1,024, +-1,024).

Timing loop
~~~~~~~~~~~

The Gardner error of symbol k is

   e_T = mI (pI - cI) + mQ (pQ - cQ)   for k >= 1,   e_T = 0 for k = 0,

with p = p_k. It is positive when the symbol points are early. The loop
then computes

   i_(k+1) = sat_16(i_k + round(e_T / 2^KI_T)),
   step = sat_24(i_(k+1) + round(e_T / 2^KP_T)),
   s = mu_k + step,
   carry = floor(s / 2^24)   (-1, 0 or 1),
   mu_(k+1) = s - carry x 2^24,
   n_(k+1) = n_k + 2 + carry,
   p_(k+1) = c.

A carry of +1 or -1 is a slip: symbol k + 1 starts three or one samples
after symbol k instead of two. Slips follow from the recursion alone and
need no other rule.

Carrier derotation
~~~~~~~~~~~~~~~~~~

The NCO takes the 10 bits of the phase nearest to it,

   a = round(phi_k / 2^14) mod 1024,

and looks up S = T[a] and C = T[(a + 256) mod 1024] in a sine table of 1,024
entries,

   T[a] = round(4096 sin(2 pi a / 1024)),

with halves rounded up (no entry other than 0 and +-4,096 lies on a half or
an integer). The derotated symbol y is

   yI = sat_12(round((cI C + cQ S) / 2^14)),
   yQ = sat_12(round((cQ C - cI S) / 2^14)),

which is c exp(-j 2 pi phi_k / 2^24) at the scale of the demapper, a
noiseless QPSK symbol near (+-256, +-256).

Reference point and phase error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference point a = (aI, aQ) of symbol k is, on the preamble (k < P),
the known symbol, aI = 256 (1 - 2 b0) and aQ = 256 (1 - 2 b1) with b0 and b1
the I and Q bits of preamble symbol k. On the data (k >= P) it is the
decision on y, the constellation point of the demapper's modulation nearest
to y, taken as follows, with sg(v) = +1 for v >= 0 and -1 otherwise:

- QPSK: a = (256 sg(yI), 256 sg(yQ)).
- 8PSK: a = (334 sg(yI), 139 sg(yQ)) when abs(yI) >= abs(yQ), otherwise
  (139 sg(yI), 334 sg(yQ)).
- 16QAM: each rail separately, aI = sg(yI) x 342 when abs(yI) >= 228 and
  sg(yI) x 114 otherwise, and the same for aQ.

When SOFT is not zero, a QPSK data symbol uses a soft reference instead of
the decision, each rail separately,

   aI = max(-256, min(256, round(SOFT x yI / 2))),

and the same for aQ. The reference then follows the symbol where the
decision is least reliable, so a symbol near a decision boundary adds
little to the error. SOFT has no effect on the preamble, on 8PSK or on
16QAM.

The phase error is

   e_P = yQ aI - yI aQ,

which lies within 22 bits signed and is positive when y leads a. When LIMIT
is not zero, the error of an 8PSK data symbol is then limited,

   e_P = max(-256 LIMIT, min(256 LIMIT, e_P)),

because a wrong 8PSK decision turns the error by a whole sector and would
otherwise move the loop further than a correct one. LIMIT has no effect on
the preamble, on QPSK or on 16QAM. With SOFT and LIMIT at zero, the
reference and the error are the decision's, as they are for the other
modulations.

Phase loop
~~~~~~~~~~

The phase loop starts wide and narrows as k grows, towards the PHASE_LOOP
shifts. With

   L_k = floor(log2(k + 1)),
   kp_k = min(KP_P, max(6, L_k + 2)),
   ki_k = min(KI_P, max(11, 2 L_k + 1)),

the loop computes

   f_(k+1) = sat_24(f_k + round(e_P x 2^8 / 2^ki_k)),
   phi_(k+1) = (phi_k + f_(k+1) + round(e_P x 2^8 / 2^kp_k)) mod 2^24.

The shifted terms are taken at full width before the saturation and the
modulo. With the recommended shifts below, kp_k reaches KP_P at k = 63 and
ki_k reaches KI_P at k = 127. The wide start refines the acquisition's
phase and frequency over the preamble, close to a least-squares fit of both
over the symbols seen so far, and the narrow end keeps the decision-directed
loop from slipping.

Output
~~~~~~

Preamble symbols (k < P) give no output. Each data symbol gives y with
kind SymData, and the last (k = P + D - 1) with kind SymLast, together with
the burst's modulation, LLR scale and tag. The tracker leaves the loops
running across the boundary between preamble and data, so the only change
at k = P is the source of the reference point. Symbols of one carrier leave
in order, and symbols of different carriers interleave.

A burst that ends early gives one SymEnd with its result instead of its
remaining symbols, and nothing after it. The symbol field of a SymEnd is
zero, and the result field of SymData and SymLast is zero.

Recommended loop settings
~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ====  ====  =====  ====
register        KP    KI    LIMIT  SOFT
==============  ====  ====  =====  ====
TIMING_LOOP     3     13
PHASE_LOOP      8     15    96     4
==============  ====  ====  =====  ====

These give a timing loop with a proportional gain of about 1/200 of the
timing error a symbol, and a phase loop that ends at about 0.014 of the
symbol rate in noise bandwidth. SOFT = 4 gives a QPSK reference of twice
the symbol up to the point's own level, close to the tanh of the optimal
soft detector at Es/N0 near 3 dB. LIMIT = 96 limits an 8PSK error to about
0.19 rad at the point's magnitude. We chose them with the bit-exact model of
the acquisition and the tracker, on 1,024-symbol bursts with a 32-symbol
preamble and H = 8, frequency offsets uniform over +-2 %, clock offsets
uniform over +-100 ppm, powers over 24 dB and random timing, at the Es/N0
where theory gives an uncoded bit error rate of 1e-2. The values around
them (KP_P 7 to 10, KI_P 14 to 17) perform alike. The accuracy run of the
model gives the figures.

Loss budget
~~~~~~~~~~~

We split the tracker's loss against the ideal receiver by replacing, one at
a time, each start value of the acquisition with the channel's true value,
and by holding each loop. A true timing sets n_0 and mu_0 from the burst's
exact centre, a true frequency or phase sets f_0 or phi_0 to the channel's
value at 24 bits, and a true gain is 2^20 over the exact amplitude. A held
timing loop keeps its integrator, at zero or, where the timing is true, at
the clock offset, and applies no proportional term. A held phase loop
advances phi_k by f_0 and applies no error. The conditions are those of the
accuracy run, with 100 coded frames a point at Es/N0 = 1.2, 1.6, 2.0, 2.5,
3.0, 4.0 and 5.0 dB, 40 8PSK bursts a point, seed 2026, and LIMIT and SOFT
at zero (``make loss-budget-demod LOSS_BUDGET_DEMOD_ARGS="--frames 100
--set phase_limit=0 phase_soft=0"``). The ideal receiver reached 1 % FER at
1.51 dB on these frames, so a gap of more than 3.49 dB means that the
model's FER stayed above 1 % up to 5.0 dB.

==============================  =============  ==========  ==============
case                            FER at 2.0 dB  gap (dB)    8PSK loss (dB)
==============================  =============  ==========  ==============
start values and loops as is    0.74           > 3.49      1.07
true timing                     0.70           > 3.49      0.33
true start frequency            0.70           > 3.49      1.07
true start phase                0.73           > 3.49      1.07
true gain                       0.79           > 3.49      1.07
all four true                   0.69           > 3.49      0.32
timing loop held                0.73           > 3.49      1.14
phase loop held                 0.97           > 3.49      no crossing
all true, timing loop held      0.56           > 3.49      0.29
all true, phase loop held       0.00           0.01        0.18
all true, both loops held       0.00           0.01        0.14
==============================  =============  ==========  ==============

The coded loss is the phase loop's. It loses most frames at 2 dB even when
it starts from the true frequency and phase, because its wide start and its
decision-directed data stage slip at that Es/N0, while the same start with
the loop held costs 0.01 dB. A held loop is no remedy either, since the
start frequency from a 32-symbol preamble is far too coarse to hold over
848 symbols. The 8PSK loss comes from two bursts whose phase loop slipped
within the first hundred data symbols. Their start timing was close to the
true one, and the true timing only changed the loop's path past the slip.
The acquisition's gain and phase cost nothing measurable.

With the recommended LIMIT and SOFT, the accuracy run (``make
accuracy-demod ACCURACY_DEMOD_ARGS="--jobs 2"``, 1,000 frames a point, seed
2026) gives a coded FER of 0.473 at 2.0 dB, 0.255 at 3.0 dB and 0.038 at
5.0 dB, so the gap is still more than 3.48 dB, and 8PSK, QPSK and 16QAM
losses of 0.33, 0.13 and 0.37 dB. On the same frames at 2.0, 3.0 and
5.0 dB (``make accuracy-demod ACCURACY_DEMOD_ARGS="--parts fer --frames
1000 --esn0 2.0 3.0 5.0 --jobs 2"``, once as it stands and once with
``--phase-soft 0 --phase-limit 0``), the two fields take the FER from
0.638, 0.348 and 0.066 to 0.526, 0.261 and 0.044. Section Tracker carrier
recovery of the demodulator microarchitecture explains why the coded
figure needs more known symbols than a 32-symbol preamble gives.

Ring reads and overrun
~~~~~~~~~~~~~~~~~~~~~~

The tracker reads ring word r (samples 2r and 2r + 1) and keeps the last
three words it has read with the carrier's state. We write d = 2r - n_k for
the visit of symbol k, with r the next word to read. At the start,
r = floor((n_0 - 2) / 2), so d is -2 or -3. A visit then does one of three
things:

- d <= 0: it reads word r and produces no symbol (r and d grow by 1 and 2).
  A burst starts with two such visits, and a slip of +1 may cost one more.
- d = 1 or 2: it reads word r and produces symbol k.
- d >= 3: it reads nothing and produces symbol k.

After a symbol visit, d becomes d + 2 (when it read) - 2 - carry, so d stays
within 0 .. 3. A visit that needs word r waits until the ring has reported
word r written.

A burst ends as OVERRUN when the last word written on its carrier, w, is 255
or more words after the next word to read, that is when
(w - r) mod 2^(counter_width - 1) lies in 255 .. 2^(counter_width - 2) - 1.
The next word written would overwrite word r. The tracker checks this in
every cycle, also while it is held back by the demapper, and ends the burst
at its next visit.

Ends and aborts
~~~~~~~~~~~~~~~

An abort, or an OVERRUN found as above, marks the carrier's burst as ending,
with the first such result kept. An abort wins over an OVERRUN found in the
same cycle. The next visit of the carrier then produces the SymEnd and
releases the carrier. An abort for a carrier that holds no burst is ignored,
and so is an abort for a carrier whose last symbol's visit has already
started, because that burst completes normally. An abort in the cycle in
which a start is taken for its carrier is ignored.

Demapper
--------

Each data symbol carries m = 2, 3 or 4 coded bits b0 .. b(m-1), sent and
delivered in that order. The constellations, with integer coordinates at
the scale of y, are:

- QPSK: point (256 (1 - 2 b0), 256 (1 - 2 b1)).
- 8PSK: the label L = 4 b0 + 2 b1 + b2 sits at position k with
  L = k XOR (k >> 1) (Gray order around the circle). The points of
  positions 0 .. 7 are (334, 139), (139, 334), (-139, 334), (-334, 139),
  (-334, -139), (-139, -334), (139, -334), (334, -139).
- 16QAM: I = v(b0, b2) and Q = v(b1, b3), where v(sign, outer) is
  (1 - 2 sign) x (outer ? 342 : 114).

All three have nearly the energy of the QPSK points (131,072, 130,877 and
129,960). For each bit, the max-log metric is

   D_b = min over points with b = 0 of abs(y - s)^2
         - min over points with b = 1 of abs(y - s)^2,

computed exactly (it fits in 26 bits). With the burst's LLR scale a (0 to
255, in sixteenths) the soft value is

   v_b = sat_8(round(D_b x a / 2^16)).

A positive value favours a one, as the decoder expects. For QPSK,
D_b0 = -1024 yI, so a = 16 gives v = -yI / 4 for small yI.

Soft values and beats
---------------------

The soft values of a burst are numbered in symbol order and bit order from
0, and value j goes to lane j mod 8 of the burst's beat floor(j / 8). The
number of values is mD, so the last beat holds mD - 8 (ceil(mD / 8) - 1)
values.
