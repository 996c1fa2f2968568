Demodulator design review
=========================

The demodulator plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The reviewer worked concrete cases
through it and reported the faults below, each with its failing case. Every
fix is part of the demodulator's specification. The last column names the
test or run that covers the case.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A sample counter cleared at each superframe start judged the first
       entry of the next superframe LATE before its burst was sent, and a
       window across a superframe start could not be expressed. Waiting
       instead let a late entry take a burst of the next superframe under
       its tag.
     - high
     - A free-running counter per carrier, cleared only by reset. The
       superframe marker latches the counter into SF_COUNT. Indices are
       compared in half-range arithmetic.
     - ``dv/demod/top/test_dmd_review.py`` d1_superframes (entries across
       superframe starts, a window across a marker, a late entry) and
       d1_counter_wrap (the small build's 16-bit counter wraps under
       traffic)
   * - D2
     - Bursts on two carriers ending close together reached the decoder in
       the opposite order to their jobs, so the decoder retired the first
       job as INPUT_MISSING and discarded its burst.
     - high
     - A status is posted when the burst's TLAST beat is taken, so statuses
       and burst ends share one order. Software reassembles by TID and
       pushes the decoder's job after popping the status.
     - ``dv/demod/top/test_dmd_review.py`` d2_end_order (offsets that
       reverse the end order, status order against TLAST order)
   * - D3
     - One carrier at 8 Msample/s behind 15 carriers at 3.6 Msample/s with
       the largest preamble and window, all regions complete together. The
       fast carrier's request waited 3,840 cycles and needed 712 samples of
       a 512-sample ring.
     - high
     - The acquisition engine reads two samples a cycle (136 cycles a burst
       at most) and the ring holds two-sample words. The span is about 472
       of 512 samples in this case.
     - ``dv/demod/top/test_dmd_review.py`` d3_rate_mix (the same rate mix
       and alignment, no OVERRUN or LATE)
   * - D4
     - A threshold relative to the region's own energy missed 4.9 % of
       bursts at Es/N0 = 1 dB for 1e-3 false detections, because the burst
       raises that energy by about 3 dB.
     - high
     - The threshold is a multiple of a per-carrier noise floor averaged
       over samples outside every burst's extent, readable and writable by
       software.
     - ``make accuracy-demod`` detection run; ``dv/demod/top/test_dmd_review.py``
       d4_noise_floor (estimate, hold and override)
   * - D5
     - A tracker taking one sample a visit stayed about 100 samples behind a
       carrier at 8 Msample/s, so the last symbol of a 256-symbol burst left
       at least 800 cycles after the last sample.
     - high
     - One symbol (two samples) a visit, so a carrier is tracked at twice its
       fastest input rate and the backlog drains during the burst. The
       latency under full load is at most 1,000 cycles.
     - ``dv/demod/top/test_dmd_perf.py`` latency and throughput
   * - D6
     - A burst ending as OVERRUN after some beats had left put TLAST on a
       beat that was already gone, so the burst was never closed.
     - medium
     - A burst that ends early after a beat has entered the output FIFO is
       closed by one more beat with TLAST and TKEEP zero.
     - ``dv/demod/top/test_dmd_review.py`` d6_early_ends (OVERRUN under
       back-pressure, ABORTED and RATE_ERROR in mid-burst, one TLAST a
       started burst)
   * - D7
     - The shortest bursts (64-symbol preamble, +-16 window, 32 data
       symbols) back to back at full load raised a request every 192 cycles
       against 256 cycles of acquisition.
     - medium
     - The two-sample read of D3 (at most 136 cycles a request).
     - ``dv/demod/top/test_dmd_review.py`` d7_shortest_bursts (no OVERRUN
       or LATE)
