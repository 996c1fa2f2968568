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

Findings after the first build
------------------------------

The built demodulator was then read and measured against its targets, and
the findings below were worked the same way. Rows D8 and D9 change the
algorithm, so they were shown in the floating-point model and then in the
bit-exact model before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D8
     - At Es/N0 = 1 dB, 4 of 10,000 bursts were reported DETECTED 10 to 30
       samples from their true start, so their soft values were wrong under
       a good status. Summing segment energies leaves sidelobes of a median
       0.25 of the peak, and noise pulled the true peak below them.
     - high
     - A burst found more than one sample off its start counts as missed.
       The metric adds twice the magnitude of the products of neighbouring
       segments to the energies, so segments that agree in phase win. The
       result comes at most 136 cycles after the first read.
     - ``make accuracy-demod`` detection run;
       ``dv/demod/units/test_acq.py`` against the model;
       ``dv/demod/model/tests/test_dmd_model_acq.py`` (a stronger copy of
       the preamble with inverted segments loses)
   * - D9
     - The coded frame error rate stayed above 1 % up to 5 dB. The loss
       budget puts the loss in the decision-directed phase loop, which slips
       at 2 dB even from the true start values. Two of 240 8PSK bursts lost
       lock (1.07 dB).
     - high
     - A soft QPSK reference and a limit on the 8PSK phase error
       (PHASE_LOOP SOFT and LIMIT). The 8PSK loss is met. The coded target
       is not, because a 32-symbol preamble cannot give the frequency that
       the loop needs (known issue).
     - ``make accuracy-demod``, ``make loss-budget-demod``;
       ``dv/demod/units/test_track.py`` soft_reference_and_limit; every
       top-level test runs with the recommended SOFT and LIMIT
   * - D10
     - A carrier past the rate limit moves its ring's write up to one word
       every two cycles. A search already running when its carrier is
       aborted, or a tracker visit picked in the cycle that finds OVERRUN,
       can then read the word being written, which the macros leave
       undefined. No path was found under legal traffic or across reset.
     - low
     - Each read port of the ring compares its address with the write of
       the same cycle and returns the word being written. An assertion
       checks that only a carrier past the rate limit collides.
     - ``dv/demod/top/test_dmd_ring.py`` (reset at random points of random
       traffic, readers at the write position, output holds around the
       OVERRUN threshold); ``a_collision_only_fast`` in every test
   * - D11
     - The interface gave the order of same-cycle events but no test forced
       them, and it did not say when a status is posted after its TLAST
       beat, so the cycle in which a full queue frees its place was open.
     - medium
     - The status is posted three cycles after the TLAST beat, and the
       place is free from the cycle after the post.
     - ``dv/demod/top/test_dmd_same_cycle.py`` (every same-cycle rule of
       the interface specification, each coincidence checked at the ports)
   * - D12
     - The demapper's reservation of output beats for a last symbol was
       never tested at a nearly full output FIFO, so a fault in it
       survived every test.
     - medium
     - A demapper testbench drives symbols of several carriers at every
       FIFO level, with last symbols that push two beats.
     - ``dv/demod/units/test_demap.py``
   * - D13
     - The acquisition's LATE check at the take cannot be reached at the
       top under legal plans, so it was never run.
     - low
     - The plan and the engine run together with a ring model that holds
       the request back by 478 to 505 samples.
     - ``dv/demod/units/test_acq.py`` late_at_take
   * - D14
     - The two valid flops of the matched filter drove 1,120 and 2,141
       enables and failed setup before placement by 20.6 ns without a
       buffer tree.
     - medium
     - The filter's data registers load every cycle, the valid travels
       beside them, and only the output register keeps an enable.
     - ``make synth-timing`` of the demodulator with no net taken as ideal;
       the top-level tests
