Demodulator microarchitecture
=============================

The demodulator is seven units under one top (``gr_tdma_demod``). Samples
flow from the input register through the matched filter into a ring buffer
per carrier. The plan watches the ring's writes, asks the acquisition engine
to search each burst's region, and hands each found burst to the tracker,
which reads the ring one symbol of one carrier a visit. The demapper turns
the tracker's symbols into soft values, packs them into beats and closes
each burst, and the plan then posts its status.

::

  s_axis_sample -> input register -> gr_dmd_mf -> gr_dmd_buf -> gr_dmd_track -> gr_dmd_demap -> m_axis_soft
                         |                |          |   |          ^    ^            |
                         v                v          |   v          |    |            | close
                    gr_dmd_plan <---------+----------+  gr_dmd_acq -+    |            v
                         |  ^  acquisition requests and results          |       gr_dmd_plan
                         |  +--------------------------------------------+------ status -> gr_dmd_regs
                         +-- tracker start and abort ------------------->+
                    gr_dmd_regs (APB, settings, plan push, status FIFO, counters, irq)

The units share only the generic wrappers of the decoder (``gr_fifo``,
``gr_ram_1p``, ``gr_ram_2p``, ``gr_rr_arb``, ``gr_rst_sync``). Types are in
``gr_dmd_pkg`` and reach the units as type parameters. Every unit takes
``CFG`` and the run-time settings (``settings_t``) from the registers.

Unit interfaces
---------------

Every valid/ready pair below follows the AXI rule: a transfer happens in a
cycle with both high, valid never waits for ready, and payload and valid hold
until the transfer. A port with valid only is a pulse that the receiver
always takes.

======================  ==================  ==================================================
from, to                signals             meaning
======================  ==================  ==================================================
top, plan               in_valid,           registered input sample (carrier below
                        in_carrier,         ``carriers``); the plan returns the sample's index
                        in_marker,          in the same cycle from the carrier's counter
                        in_index
top, mf                 in_valid,           sample with its index
                        in_sample
mf, buf/plan/acq        out_valid,          filtered sample, in input order, at most one a
                        out_sample          cycle, latency at most 8 cycles
mf, regs                rate_error          one bit a carrier, pulse when a sample arrives
                                            less than 8 cycles after the previous one
buf, plan/track         written_valid,      word 2w .. 2w+1 of a carrier was written and
                        written             reads the new value from the next cycle on
acq/track, buf          rd_valid, rd,       read of one word; the data is valid two cycles
                        rd_data             after the request; one read a cycle a port
plan, acq               acq_req (v/r)       one search; ready is high only while the engine
                                            is idle, and the plan raises valid only in such
                                            a cycle, after its LATE check of that cycle
acq, plan               acq_rsp (v)         the result of the request, in request order
plan, acq               fsample_outside     the filtered sample of this cycle lies outside
                                            every pending burst's extent (combinational)
regs, acq               noise_write (v)     load a carrier's noise floor
acq, regs               noise_floor         each carrier's estimate
plan, track             trk_start (v/r)     start tracking a found burst
plan, track             trk_abort (v)       end the carrier's tracked burst with the given
                                            result, ignored when the carrier has none
track, demap            sym (v/r)           one data symbol, the last data symbol, or an
                                            early end, of one carrier
demap, plan             close (v)           a burst closed on the output, with its result and
                                            the count of delivered symbols
plan, demap             close_allow         a TLAST beat may be offered
plan, regs              status (v/r)        one status into the status FIFO
regs, plan              push (v), ready     plan push; ready is the combinational answer of
                                            the plan in the access cycle
regs, plan              rate_error          sticky RATE_ERROR bits
plan, regs              superframe,         marker pulse a carrier, latched and current
                        sf_count,           counts, queue levels
                        sample_count,
                        plan_level
======================  ==================  ==================================================

Status path
~~~~~~~~~~~

The status FIFO sits in ``gr_dmd_regs`` and only the plan pushes it. Two
rules keep a TLAST beat and its status together without a loss:

- The demapper offers a TLAST beat only while ``close_allow`` is high, and
  the close message of that burst leaves the demapper in the cycle its TLAST
  beat is taken. The close of a burst that ends early without any beat
  leaves in any cycle with ``close_allow`` high, in the carrier's order.
- The plan raises ``close_allow`` only when the status FIFO, counting the
  closes it has taken but not yet pushed, has a free entry that its own
  statuses cannot take. Its own statuses (LATE, MISSED, CONFIG_ERROR and
  early ends without beats) leave one entry free for a close. Once raised,
  ``close_allow`` stays high until a TLAST beat is taken.

The plan tells a close with a TLAST beat from one without by its symbol
count, because a burst with a beat has delivered at least two symbols. TLAST
closes wait in a queue of 4 in the plan so that their statuses keep the TLAST
order. A found burst is handed to the tracker only when it is its carrier's
oldest entry, that is, once every earlier status of the carrier has been
posted. The demapper relies on this rule. The close of a burst without
beats does not pass through the output FIFO, so it would overtake the TLAST
beat of an earlier burst of the same carrier if that burst were still in
the FIFO (assertion ``a_burst_after_close``).

Matched filter
--------------

A sample passes six registers from ``in_valid`` to ``out_valid``: the read
of its carrier's delay line and fill count, the pre-add of the symmetric
taps, the 34 products, four group sums a rail, the final sum, and the
rounding and saturation. It leaves exactly 6 cycles after it enters, in
input order. The shifted line is written back in the cycle of the pre-add.

Only the valid flops of the pipeline are reset. The data registers of the
first five stages have no enable and load in every cycle, and the delay
lines are read in every cycle, because an enable on them would make one
valid flop drive more than a thousand flops (the products alone are 1,122
bits). The output register keeps its enable, so ``out_sample`` holds the
last filtered sample between valids. An idle cycle reads line 0 when the
input's carrier number lies past the last carrier.

Ring buffer
-----------

Each carrier has 256 words of two filtered samples (``ring_samples`` / 2).
Word w of carrier c is at address c x 256 + (w mod 256). The even sample of a
pair waits in a holding register of its carrier until the odd one arrives.
The buffer keeps two copies of the array, each a two-port RAM behind
``gr_ram_2p``, so that the acquisition engine and the tracker each read one
word a cycle while one word is written. The RAM is read in the request's own cycle
and its output registered, because the macro's clock-to-output delay leaves
no room for the readers' logic in the same cycle. The macros do not handle a
read and a write of one address in one cycle, so a reader never reads word w
once the carrier's newest written word is past w + 254. The tracker's
OVERRUN rule and the plan's LATE check at the acquisition keep to this.

A carrier past the rate limit (RATE_ERROR) can still bring its write to the
word that a reader is on, because a search that is already running keeps
reading after the abort, and a tracker visit picked in the cycle that finds
OVERRUN still reads. Each read port therefore compares its address with the
write of the same cycle. A colliding read is kept off the macro and returns
the word being written, and an assertion checks that only a carrier past
the rate limit collides.

Acquisition engine
------------------

The engine holds the request, the preamble's coefficients (reordered for
the word line at the request), the carrier's floor and THRESHOLD. Its
submodules are:

=====================  ====================================================
module                 role
=====================  ====================================================
``gr_dmd_acq_corr``    line of the last 64 ring words, each sample kept as
                       xI + xQ and xI - xQ, so that every term of C_g is
                       one of them or its negative. Each cycle after a
                       word enters it gives C_g, E and M for two offsets
                       (even and odd lane) in four stages: correlations,
                       rounding with squares and neighbour products, the
                       sums E, ZI and ZQ, then Y and M.
``gr_dmd_acq_peak``    running peak of M, its two neighbours, E at the
                       peak, and the C_g of all three
``gr_dmd_acq_est``     interpolation weight and the C'_g (three cycles), two
                       complex multipliers shared by the frequency products
                       and the segment rotations, one CORDIC for both angles
``gr_dmd_acq_frac``    15-step shift-subtract divider of the timing fraction
``gr_dmd_acq_amp``     normalization, the square-root tables and the two
                       products of amplitude and gain
``gr_dmd_cordic``      vectoring CORDIC: half plane and length, then the
                       normalized vector, then 3 micro-rotations a cycle, 7
                       cycles from start to angle
``gr_dmd_acq_noise``   sample power, then the floor update a cycle later
=====================  ====================================================

The line holds line segment j (positions 8j to 8j + 7) against preamble
segment G - 1 - j, so the frequency products need no reordering. The word
that completes a window gives the offsets t and t + 1 of its two lanes, and
the peak search takes the even lane first, which keeps the earliest of
equal peaks. R x N x P is formed in the first three cycles of a search and
compared with M0 x 2^17 in the cycle after the last metric.

The squares and neighbour products take the rounded correlations B_g of
12 bits a rail. The rounding adds 16 to each 17-bit rail of C_g and drops
five bits in the same stage as the multipliers, while C_g itself travels on
at full width for the estimates. Each neighbour product B_(g+1) conj(B_g)
uses three multipliers instead of four:

   S = BI_g (BI_(g+1) + BQ_(g+1)),
   ZI term = S - BQ_(g+1) (BI_g - BQ_g),
   ZQ term = S - BI_(g+1) (BI_g + BQ_g).

The rail sum and difference of a segment are formed once and serve both of
its pairs. A lane thus has 2 G squares of 12 by 12 bits and 3 (G - 1)
products of 12 by 13 bits, 32 squares and 42 products for both lanes at
G = 8, where the full-width metric had 32 squares and 56 products of 17 by
17 bits. The two offsets of a cycle read different samples and have no
operand in common, and both lanes work in every cycle of a window, so each
lane keeps its own multipliers. E and M are scaled back to the units of
the full-width metric by shifts of the sums.

The magnitude Y takes absolute values, a compare and shifted adds, and
shares its stage with the final add of M. E of each offset travels with M
so that the peak search can keep E(T) >> 2 for the amplitude.

A search takes P + 2H + 1 reads. A detected burst's result follows
P + 2H + 39 cycles after the first read (135 at P = 64 and H = 16), and a
missed one 30 cycles earlier. After the result, the engine is ready again
in the next cycle.

Tracker scheduling
------------------

In each cycle the scheduler picks at most one
carrier by round robin, starting after the carrier it picked last. A carrier
is eligible when all of these hold:

- it holds a burst,
- its burst is ending, or its next visit reads nothing (d >= 3), or the
  ring reported the word it reads written at least two cycles earlier,
- it was not picked in any of the previous 7 cycles,
- the tracker's output queue (10 entries) has room for the symbols of every
  visit in flight and of this one.

A start is taken only for a carrier that holds no burst and was not picked
in the previous 7 cycles, and only when no other start was taken in the
previous 7 cycles. A start that can be taken takes the cycle's pick, and no
visit is picked in that cycle. Each part of a carrier's state is read no
earlier than the cycle of the pick and written back at most 7 cycles after
it was read, so two picks of one carrier 8 cycles apart need no bypass. A
visit's symbol reaches the output queue 7 cycles after its pick.

Tracker carrier recovery
------------------------

The phase loop is the one of the algorithm specification, a second-order
loop on the derotated symbol with a schedule that is wide over the preamble
and narrows on the data. On the data it takes two refinements, each set
by a PHASE_LOOP field that leaves the loop as it was when zero:

- QPSK: a soft reference, the symbol scaled by SOFT / 2 and limited to the
  point's level on each rail, in place of the hard decision.
- 8PSK: the phase error limited to 256 LIMIT.

The soft reference is one small multiply by a 3-bit constant, a rounding
shift and a clamp a rail. It is formed in the stage that rounds the
derotated symbol and registered beside it, and the decision stage selects
it in place of the hard decision. The limit's bounds are registered in the
decision stage, and the compares against them run beside the subtraction of
the error products, so the clamp adds one select before the two shifted
terms. Neither
adds state to a carrier's context or a divide. Each adds a few levels of
logic to the error path, which must fit the visit's existing stages so
that the phase loop still closes within the 8 cycles between visits.

We compared the candidates in a floating-point model of the phase loop
(symbol-rate samples with exact timing and gain, the acquisition's segment
estimator, 400 QPSK bursts of 848 data symbols and 1,500 8PSK bursts of
1,024) before building the chosen ones bit-exact:

- A fine data-aided frequency estimate over the whole preamble gains
  nothing, because the acquisition's estimate is already near the bound of
  a 32-symbol preamble (about 1.7e-3 cycle a symbol at Es/N0 = 2 dB), and the
  loop's wide start refines it to that bound anyway.
- A frequency detector on consecutive data symbols (the cross product of
  decision-corrected symbols) feeding the integrator makes every case worse
  at low Es/N0. One lag carries far less frequency information than the
  phase loop's own integrator, and its noise is large.
- A look-ahead over the first data symbols in the ring does not converge in
  time. A fourth-power estimate over 448 data symbols was still off by
  several times 1e-3 cycle a symbol at 2 dB, and a first pass of the loop
  over 128 data symbols ended with a worse frequency than the acquisition's.
  Both also hold the burst's start in the ring, which the buffer budget
  does not allow.
- Reliability weights help. The soft QPSK reference removes a third to two
  thirds of the lost bursts from 3 to 6 dB, and the 8PSK error limit about
  half of them at 12 dB. A limit gains nothing on QPSK, and together with
  the soft reference it loses more bursts.
- Gain tracking was not built, because the loss budget of the algorithm
  specification finds no loss from the acquisition's gain for QPSK and
  8PSK.

The coded target is out of reach of any of these. With the narrow loop
that holds at 2 dB (KP 9 to 10, KI 17 to 19), the floating-point model still
lost 1.5 % of bursts when the start frequency was off by only 1e-4 cycle a
symbol rms. Reaching that from known symbols alone takes about 200 of them
by the bound's N^1.5 law, so the figure needs a longer preamble, pilots or
decoder-aided tracking, each of which changes the burst format or the
block's ports.

Scheduling and spacing
----------------------

The matched filter's read-modify-write of a carrier's delay line and the
tracker's read-modify-write of a carrier's context each close within 8
cycles, because two samples of one carrier arrive at least 8 cycles apart
and the tracker's scheduler never picks one carrier twice within 8 cycles.
Neither needs a bypass.
