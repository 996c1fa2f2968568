Demodulator interface
=====================

The demodulator (``gr_tdma_demod``) takes the channelized samples of up to 16
carriers of a multi-frequency TDMA return link on one AXI4-Stream input,
finds each planned burst by its preamble, recovers its timing, frequency,
phase and amplitude, and delivers 8-bit soft values per coded bit on one
AXI4-Stream output, tagged per burst. Software plans bursts and reads their
outcome through APB4. Everything runs on one clock (``clk_i``, 64 MHz) with
one active-low asynchronous reset (``rst_ni``).

The arithmetic behind every number named here is in the demodulator's
algorithm specification. This document says what is seen at the ports and
registers, in enough detail to verify the block from.

Build parameters
----------------

The top takes one parameter ``CFG`` of type ``gr_dmd_cfg_t``
(``gr_dmd_pkg``).

================  ========  =========  ============================================
field             default   small      meaning
================  ========  =========  ============================================
carriers          16        2          carriers of the build, 1 to 16
counter_width     32        16         bits of each carrier's sample counter
plan_depth        4         4          pending plan entries a carrier
ring_samples      512       512        ring buffer a carrier, in filtered samples
status_depth      64        64         status FIFO entries
out_depth         32        32         output FIFO beats
================  ========  =========  ============================================

CI lints, elaborates and tests both columns.

Ports
-----

===========================  =====  =====  ===================================================
port                         dir    bits   content
===========================  =====  =====  ===================================================
clk_i                        in     1      clock
rst_ni                       in     1      asynchronous reset, active low
psel_i, penable_i, pwrite_i  in     1      APB4
paddr_i                      in     12     byte address, bits 1:0 ignored
pwdata_i                     in     32
pstrb_i                      in     4      a write with PSTRB other than 1111 fails
pprot_i                      in     3      ignored
prdata_o                     out    32
pready_o                     out    1      low in reset, high otherwise
pslverr_o                    out    1
s_axis_sample_tvalid_i       in     1
s_axis_sample_tready_o       out    1      low in reset, high otherwise
s_axis_sample_tdata_i        in     32     {Q[15:0], I[15:0]}, two's complement
s_axis_sample_tid_i          in     4      carrier
s_axis_sample_tuser_i        in     1      superframe start marker of that carrier
m_axis_soft_tvalid_o         out    1
m_axis_soft_tready_i         in     1
m_axis_soft_tdata_o          out    64     eight soft values, lane k in bits 8k+7:8k
m_axis_soft_tkeep_o          out    8      lane k valid
m_axis_soft_tid_o            out    4      carrier
m_axis_soft_tuser_o          out    9      8 start of burst, 7:0 tag
m_axis_soft_tlast_o          out    1      last beat of a burst
irq_o                        out    1      level, see Interrupt
===========================  =====  =====  ===================================================

Input stream
------------

The input is real time. TREADY is high in every cycle out of reset, and a
sample is taken in every cycle with TVALID high. A sample whose TID is not
below ``carriers`` is discarded and has no effect. Every other sample is
counted, filtered and written to its carrier's ring buffer whether the
carrier is enabled or not.

Each carrier nominally delivers two samples per symbol of its own rate, and
at most one sample every 8 cycles. A sample that arrives less than 8 cycles
after the previous sample of its carrier (for example cycles 100 and 107)
sets that carrier's bit in RATE_ERROR. The bit is sticky until software
writes it with one. While it is set, the filtered values of that carrier are
not specified, and its bursts end as described under Errors.

Time base
---------

Each carrier has a sample counter of ``counter_width`` bits. It is cleared by
reset only, and every counted sample of the carrier takes the counter's value
as its index and then increments it, so the first sample after reset has
index 0. SAMPLE_COUNT reads the counter, that is the index of the carrier's
next sample.

A sample with TUSER[0] set latches its own index into the carrier's
SF_COUNT register and sets the carrier's bit in SF_FLAGS. Nothing else
changes, so a marker in the middle of a burst or of a search window has no
effect on the burst.

Indices are compared in half-range arithmetic of ``counter_width`` bits: a
is after b when (a - b) modulo 2^counter_width lies in 1 .. 2^(counter_width-1) - 1. Plan
entries therefore work across the counter's wrap, and software must push an
entry less than 2^(counter_width-1) samples before its start. Only the low
``counter_width`` bits of a start index are used.

Plan entries
------------

Software describes each expected burst by a plan entry. It writes
PLAN_START, PLAN_CFG and PLAN_DATA and then any value to PLAN_PUSH, which
copies the three registers into the carrier's queue. The registers keep their
values after a push.

===============  ============================================================
field            meaning
===============  ============================================================
start            index of the input sample at the centre of the first
                 preamble symbol, as the terminal is planned to send it
carrier          0 .. carriers - 1
half_window      search half-window H in symbols, 0 .. 16
preamble         one of the four preambles of the table
modulation       0 QPSK, 1 8PSK, 2 16QAM, 3 reserved
data_symbols     D, 32 .. 8,192
llr_scale        soft-value scale in sixteenths, 0 .. 255
tag              8 bits, returned with the soft values and the status
===============  ============================================================

A push to a carrier that is below ``carriers`` and whose queue holds
``plan_depth`` entries is refused. It completes with PSLVERR, counts in
CNT_REFUSED, sets PUSH_REFUSED in IRQ_STATUS and has no other effect. An
entry holds its place in the queue from the push until its status is posted
in the status FIFO, and PLAN_LEVEL shows the places held. Entries whose
carrier is not below ``carriers`` wait for their status in one queue of
``plan_depth`` places of their own, and a push that finds it full is refused
in the same way. Every other push is taken, and every taken push produces
exactly one status. The statuses of one carrier's entries are posted in push
order.

An entry is illegal when its carrier is not below ``carriers`` or not
enabled, H is above 16, D is outside 32 .. 8,192, the modulation is reserved,
or the preamble's segment count (PRE_LEN) is outside 2 .. 8. Legality is
checked at the push against the registers of that moment, and the entry keeps
the segment count of that moment for its region, its extent and its
acquisition. An illegal entry whose carrier is below ``carriers`` takes a
place in the carrier's queue and completes as CONFIG_ERROR when it reaches
the head. An illegal entry whose carrier is not below ``carriers`` completes
as CONFIG_ERROR at once.

Burst life
----------

Filtered sample n of a carrier is the matched filter's output for input
sample n, which is centred on input sample n - 16. The centre of a burst's
first preamble symbol is therefore expected at filtered index
c = start + 16. With P = 8 x PRE_LEN preamble symbols and a half-window of H
symbols, the burst's region is filtered samples c - 2H - 4 to
c + 2H + 2P + 3, and the burst's extent, which the noise floor leaves out,
is c - 2H - 4 to c + 2H + 2P + 2D + 3. An illegal entry has neither.

The entries of a carrier are served one at a time in push order. The entry
that is served is the head, and it moves through these steps.

1. Wait. When an entry becomes the head, it completes as LATE if the input
   sample c - 2H - 4 has already been taken. Otherwise it waits until the
   ring word that holds sample c + 2H + 2P + 3 has been written. For an
   entry that becomes the head at its push, the samples taken are those
   accepted on the input up to and including the cycle of the push's access,
   and sample index a has been taken when the counter is after a.
2. Acquisition request. The request joins one queue for all carriers, which
   is served in arrival order and holds ``carriers`` x ``plan_depth``
   requests. The next entry of the carrier becomes the head as soon as the
   request has joined the queue. The request of an entry that has ended
   stays in the queue until the engine would reach it and is then dropped.
   A region that completes while the queue is full, which only such requests
   can cause, waits for a free place.
3. Acquisition. When the acquisition engine takes the request, the entry
   completes as LATE if its region start is 480 or more samples behind the
   carrier's counter, that is, if (counter - (c - 2H - 4)) modulo
   2^counter_width is 480 or more with the counter of the cycle of the take.
   Otherwise the engine searches the region and returns the burst as found
   or MISSED.
4. Tracking. A found burst is tracked from its first preamble symbol to its
   last data symbol once the carrier's previous burst has closed on the
   output and the statuses of all earlier entries of the carrier have been
   posted. A status that waits for room in the status FIFO therefore holds
   back the next burst of its carrier. Its data symbols are demapped and
   leave on the output stream.
5. Close. The burst closes when its TLAST beat is taken, or, for a burst
   that ends without any output beat, when its outcome is decided.

A filtered sample enters the carrier's noise floor only when it lies outside
the extent of every legal entry that holds a place in the carrier's queue in
the cycle in which the sample leaves the matched filter.

The last input sample of a burst is the second sample of its last symbol,
input index start + 2 (P + D) - 1. The latency figures of the demodulator
run from the cycle this sample is taken to the cycle the burst's TLAST beat
is taken.

The regions of consecutive entries of one carrier must not overlap, so an
entry that becomes the head after its predecessor's request is never LATE
unless it was pushed after its region had started. Software must also keep
each burst's extent inside the carrier's ring span (below).

A carrier's ring holds its last 512 filtered samples. A burst whose samples
are overwritten before the tracker has read them ends as OVERRUN. This
happens only when the output is held back for long or when the carrier's
unprocessed span grows past the ring, and never under the loads of the
demodulator's budgets.

Output stream
-------------

Each data symbol gives 2 (QPSK), 3 (8PSK) or 4 (16QAM) soft values in the
order of its coded bits. The values of a burst are packed in order into
beats of eight, value 8j + k of the burst in lane k of the burst's beat j.
Preamble symbols give no values. Every beat of a burst carries the carrier in
TID and the tag in TUSER[7:0]. The first beat has TUSER[8] set. The last beat
has TLAST set and TKEEP marks its valid lanes from lane 0 up. Every other beat
has TKEEP 0xFF. Invalid lanes are zero.

Beats of different carriers interleave, while the beats of one burst leave
in order and no beat of a carrier's next burst leaves before the TLAST beat
of its current burst.

A burst that ends early (OVERRUN, RATE_ERROR, ABORTED) after at least one of
its beats has entered the output FIFO is closed by one more beat with TLAST
set, TKEEP and all lanes zero, and TUSER[8] clear. Values of the partly
filled beat are dropped. A burst that ends early before any beat has entered
the output FIFO produces no beat. Every started burst therefore ends with
exactly one TLAST.

The output FIFO holds 32 beats. While it is full the tracker stops, and
the ring buffers absorb the input.

Status
------

Each entry's status is posted in the status FIFO (64 entries) when the
entry closes. A burst with output closes when its TLAST beat is taken, so the
statuses of found bursts are in the order of their TLAST beats. Its status is
posted three cycles after the cycle of the TLAST beat, is seen by a register
read from the cycle after that, and its place in the carrier's queue is free
from that cycle too. A status is
never posted before the statuses of the earlier entries of its carrier, and
a status waits (with its TLAST beat) while the status FIFO is full, so no
status is lost. The order of statuses of different carriers is otherwise
free. A status of an entry without output is posted only while at least two
entries of the status FIFO are free, counting the statuses on their way, so
that a TLAST beat always finds a free entry. The 64th entry can therefore
only be taken by the status of a burst that closed with a TLAST beat.

The status is four words, read in STATUS_0 to STATUS_3 while it is at the
head of the FIFO. A write to STATUS_POP removes it.

======  =======  ===========  ===================================================
word    bits     field        meaning
======  =======  ===========  ===================================================
0       7:0      tag          the entry's tag
0       11:8     carrier
0       15:12    result       see below
0       29:16    symbols      data symbols delivered on the output
1       15:0     timing       found start minus c, signed, 2^-8 sample,
                              truncated (see below)
1       31:16    freq         frequency estimate, signed, 2^-16 cycle a symbol
2       15:0     amplitude    amplitude estimate
2       31:16    phase        phase estimate at the first preamble symbol,
                              2^-16 cycle
3       31:0     metric       peak correlation metric
======  =======  ===========  ===================================================

=====  ============  ========================================================
code   result        meaning
=====  ============  ========================================================
0      DETECTED      found and delivered in full
1      MISSED        no correlation peak reached the threshold
2      LATE          the region had started or was no longer in the ring
3      CONFIG_ERROR  the entry was illegal
4      OVERRUN       found, ended early because its samples were overwritten
5      RATE_ERROR    ended by the carrier's RATE_ERROR bit
6      ABORTED       ended because the carrier was disabled
=====  ============  ========================================================

The timing field is floor((2^16 (position - c) + fraction) / 2^8), with
position and fraction from the acquisition, taken modulo 2^16.

The estimates (words 1 to 3) are those of the acquisition for a found burst
(DETECTED, OVERRUN, and RATE_ERROR or ABORTED after acquisition). A MISSED
status carries the metric of the highest peak and zero estimates. Every
other status has words 1 to 3 zero, including an entry that ends while the
engine searches its region. The symbols field counts the data symbols all of
whose values entered the output FIFO in full beats or in the TLAST beat of a
complete burst, so it is D for DETECTED, and floor(8 B / m) for a burst that
ends early after B full beats, with m values a symbol.

Errors and mode changes
-----------------------

================================================  ========================================================
case                                              outcome
================================================  ========================================================
push to a full carrier queue                      PSLVERR, not taken, CNT_REFUSED, PUSH_REFUSED
illegal entry                                     taken, CONFIG_ERROR at the head, no output
region started before the entry is head           LATE, no output
region 480 or more samples behind at acquisition  LATE, no output
no peak above the threshold                       MISSED, no output
ring overwritten before the tracker read          burst ends early, closing TLAST beat if started, OVERRUN
two samples of a carrier closer than 8 cycles     RATE_ERROR bit set (sticky). While it is set, every
                                                  entry of the carrier that is the head, waits for or is
                                                  in acquisition, waits for tracking or is tracked ends as
                                                  RATE_ERROR, a tracked burst with its closing beat
carrier disabled                                  the same with ABORTED, for every entry of the carrier
superframe marker                                 SF_COUNT latched, SF_FLAGS set, nothing else
status FIFO full                                  the next TLAST beat and the next status wait
reset                                             every unit cleared, no beat or status survives, TREADY
                                                  and PREADY low until reset ends
================================================  ========================================================

A tracked burst whose last data symbol has already left the tracker when its
carrier is disabled or its RATE_ERROR bit is set completes normally. When
both RATE_ERROR and a disable apply, RATE_ERROR wins.

Both conditions act in every cycle in which they hold. In such a cycle every
entry of the carrier that has not been decided ends at once, queued entries
behind the head included, in the carrier's push order. An illegal entry
still ends as CONFIG_ERROR. A tracked burst receives one abort, whose result
is that of the first condition to apply, and ends with the result of its
close. A found burst that has already been offered to the tracker is started
and then aborted, so it can deliver beats before its closing beat. At the
head the checks apply in this order: CONFIG_ERROR, RATE_ERROR, ABORTED,
LATE.

Registers
---------

All registers are 32 bits wide at the byte offsets below. Every access
completes without wait states. An access to an unmapped offset, a write with
PSTRB other than 1111 or a refused push completes with PSLVERR, and a read
that fails returns zero. PRDATA is zero outside the access phase of a read,
so the block's read data can be ORed onto a shared bus. A write that fails
changes nothing, so a push with a
bad PSTRB is neither taken nor counted as refused. Writes to read-only
registers are ignored without error, and reads of the write-only registers
return zero without error (a read of STATUS_POP removes nothing). Reserved
bits read as zero. Per-carrier registers of a carrier not below
``carriers`` read as zero and ignore writes.

==============  ============  ======  =============================================================
offset          name          access  content
==============  ============  ======  =============================================================
0x000           ID            RO      0x47440100: 31:16 0x4744 ("GD"), 15:8 major 1, 7:0 minor 0
0x004           BUILD         RO      4:0 carriers, 13:8 counter_width, 18:16 plan_depth,
                                      31:24 status_depth
0x008           CTRL          RW      3:0 MF_SHIFT (reset 6), 11:8 NOISE_SHIFT (reset 8)
0x00C           CARRIER_EN    RW      bit c enables carrier c (reset 0)
0x010           IRQ_STATUS    RW1C    0 STATUS_READY (status FIFO not empty, not clearable),
                                      1 PUSH_REFUSED, 2 RATE_ERROR (a RATE_ERROR bit was set),
                                      3 SUPERFRAME (an SF_FLAGS bit was set)
0x014           IRQ_ENABLE    RW      same bits
0x018           STATE         RO      6:0 status FIFO level, 13:8 output FIFO level,
                                      16 acquisition busy, 31:24 acquisition queue level
0x01C           RATE_ERROR    RW1C    bit c: carrier c's sticky RATE_ERROR
0x020           SF_FLAGS      RW1C    bit c: carrier c latched a superframe marker
0x024           THRESHOLD     RW      15:0 detection threshold (algorithm specification)
0x028           NOISE_HOLD    RW      bit c: carrier c's noise floor is held, not averaged
0x02C           TIMING_LOOP   RW      4:0 KP shift (reset 3), 12:8 KI shift (reset 13) of the
                                      timing loop
0x030           PHASE_LOOP    RW      4:0 KP shift (reset 8), 12:8 KI shift (reset 15) of the
                                      phase loop, 23:16 LIMIT of the 8PSK phase error (reset
                                      0, none), 26:24 SOFT slope of the QPSK reference
                                      (reset 0, hard decisions)
0x040           PLAN_START    RW      start index
0x044           PLAN_CFG      RW      3:0 carrier, 8:4 half_window, 10:9 preamble,
                                      12:11 modulation, 23:16 tag
0x048           PLAN_DATA     RW      13:0 data_symbols, 23:16 llr_scale
0x04C           PLAN_PUSH     WO      any write pushes an entry
0x050           PLAN_LEVEL0   RO      4 bits a carrier, carrier c (0 .. 7) in bits 4c+3:4c
0x054           PLAN_LEVEL1   RO      carriers 8 .. 15 likewise
0x060 .. 0x06C  PRE_LEN       RW      3:0 segment count of preamble i at 0x060 + 4i
0x070 .. 0x07C  STATUS_0..3   RO      head status, zero when the FIFO is empty
0x080           STATUS_POP    WO      any write removes the head status, PSLVERR when empty
0x0A0 .. 0x0B8  CNT_<result>  RW      statuses posted with result code r at 0x0A0 + 4r,
                                      a write clears
0x0BC           CNT_REFUSED   RW      refused pushes, a write clears
0x100 .. 0x13C  SF_COUNT      RO      carrier c at 0x100 + 4c, last latched marker index
0x140 .. 0x17C  SAMPLE_COUNT  RO      carrier c at 0x140 + 4c, the counter
0x200 .. 0x23C  NOISE_FLOOR   RW      carrier c at 0x200 + 4c, the noise floor estimate;
                                      a write loads it and sets the carrier's NOISE_HOLD bit
0x300 .. 0x340  MF_COEF       RW      15:0 coefficient c[k] at 0x300 + 4k, k = 0 .. 16, signed
0x400 .. 0x43C  PRE_SYM       RW      preamble i, word w at 0x400 + 0x10i + 4w: symbol 16w + m
                                      in bits 2m+1:2m, bit 2m the I sign, bit 2m+1 the Q sign
==============  ============  ======  =============================================================

Counters saturate at all ones. The counter of a result counts statuses as
they are posted. IRQ_STATUS bits 2 and 3 are set by every event that sets a
bit in RATE_ERROR or SF_FLAGS, also when that bit is already set. The
acquisition queue level in STATE counts the requests that wait for the
engine, including the one being prepared for it and those of ended entries
not yet dropped. The reset values of all registers not named above are
zero. The preamble, filter, threshold and loop registers are read when they
are used: a preamble at the acquisition and tracking of each burst, the
filter coefficients at every sample, the threshold and noise floor at each
acquisition, and the loop fields at every tracked symbol. Software changes
them only while no burst that uses them is pending.

Interrupt
---------

``irq_o`` is the OR of IRQ_STATUS and IRQ_ENABLE bitwise. IRQ_STATUS bits 1
to 3 are sticky and clear when written with one. STATUS_READY follows the
status FIFO.

Same-cycle rules
----------------

- A push is checked against the queue level as it is before the access.
  An entry completing in the same cycle frees its place only from the next
  cycle.
- A status posted in the cycle of a STATUS_POP is not the one removed,
  unless the FIFO was empty, in which case the pop fails.
- A write to RATE_ERROR, SF_FLAGS or IRQ_STATUS that clears a bit in the
  cycle in which the same bit is set again leaves it set.
- A write to NOISE_FLOOR takes effect over the averaging of the same cycle.
- A counter written in the cycle of its increment reads zero afterwards.
- A write to CARRIER_EN that disables a carrier affects pushes from the next
  access on, and its entries from the next cycle on.

Reset
-----

The block has one clock domain. ``rst_ni`` is synchronized inside the block
(asserted asynchronously, released on the second clock edge). While it is
low, and until its release has passed the synchronizer, TREADY and PREADY
are low, no beat is offered, ``irq_o`` is low, and every register, counter,
queue, FIFO and context returns to its reset value. An APB access and an
input sample in the first cycle after the release are taken normally.
