Demodulator verification
========================

Every check of the demodulator compares the RTL with one reference, the
NumPy model in ``dv/demod/model`` (package ``gr_dmd_model``). Its
bit-exact part (matched filter, acquisition, tracker, demapper) and its
transaction part (registers, plan, statuses, beats) were written from the
demodulator's algorithm and interface specifications by verifiers who did not
read the RTL. A floating-point channel model in the same package shapes
bursts with a root-raised-cosine filter (roll-off 0.25) and adds frequency
offset, carrier and timing phase, clock offset, burst power, AWGN and 16-bit
quantization.

The tests are cocotb testbenches on Verilator, built as the decoder's are
(assertions on, ``--x-assign unique`` and ``--x-initial unique``, reset held
from time zero). The top-level tests drive ``gr_tdma_demod`` through its lint
wrapper at 16 carriers with a 32-bit counter and at the small build (two
carriers, 16-bit counter). APB goes through cocotbext-apb, the sample stream
is driven one sample a cycle at most from per-carrier schedules, and the
output is taken by a sink with optional back-pressure. A cycle watchdog fails
a test that hangs.

Model tests
-----------

``dv/demod/model/tests`` checks the model against independent computations:
the matched filter against ``numpy.convolve``, the demapper against brute
force distances, the channel model's power and offsets, the acquisition's and
tracker's tables against their formulas, an edge peak, index wrap, and clean
bursts of every modulation with no bit error.

Unit tests
----------

The hardest units have testbenches of their own in ``dv/demod/units``.

==============  ===============================  ==============================================
test            unit under test                  checks
==============  ===============================  ==============================================
test_acq        gr_dmd_acq with a ring model     every preamble length, H = 0 and 16, peaks at
                (2-cycle reads)                  both window edges, ties, noise only, saturated
                                                 input, back-to-back requests, the 136-cycle
                                                 budget at P = 64 and H = 16, noise-floor
                                                 averaging, hold and override, reset in
                                                 mid-search; every result field against the
                                                 model
test_acq        gr_dmd_plan and gr_dmd_acq with  the LATE check at the take: a request held
(late_at_take)  a ring model and a hold on the   until its region is 478 to 505 samples
                acquisition request              behind, LATE from 480 on with zero estimates,
                                                 searched below with the start fields against
                                                 the model
test_track      gr_dmd_track with a ring model   every modulation, clock offset of +-100 ppm
                and written events, 16 carriers  with slips both ways, frequency offsets to
                and one                          +-2 %, back-pressure, abort in mid-burst and
                                                 in the first cycle after a start, OVERRUN and
                                                 its threshold, reset in mid-burst, counter
                                                 wrap, loop shifts 0 to 31; every symbol and
                                                 every ring read against the model
test_demap      gr_dmd_demap, 16 carriers        interleaved bursts of every modulation and
                                                 LLR scale with early ends and back-pressure,
                                                 a burst's last symbol alone with one output
                                                 FIFO entry free, last symbols of up to six
                                                 carriers in flight at FIFO levels 20 to 31;
                                                 every beat and close against the model
==============  ===============================  ==============================================

Top-level tests
---------------

The top-level tests are in ``dv/demod/top``. The scoreboard checks every soft
value, TKEEP, TID, TUSER and TLAST of every beat per carrier, every status
word, the per-carrier order of statuses, and that statuses follow the order
of the TLAST beats.

====================  ==========================================================
test                  checks
====================  ==========================================================
test_dmd_regs         reset values, read-back masks, refused accesses,
                      per-carrier blocks, an APB access in the first cycle after
                      reset, reset in mid-burst on every carrier followed by a
                      read and a sample in the first cycle
test_dmd_plans        random plans over the parameter range (carriers, mixed
                      rates within both limits, every modulation, preamble
                      lengths 16 to 64, windows 0 to 16, data lengths 32 to
                      8,192, offsets at their limits), with and without output
                      back-pressure
test_dmd_errors       every row of the interface's error table: refused push,
                      every kind of illegal entry, LATE, MISSED, OVERRUN under
                      back-pressure, RATE_ERROR, carrier disable in mid-burst,
                      superframe markers in mid-burst, a full status FIFO
test_dmd_review       one directed test for each review row D1 to D7 (design
                      review table), and the counter's wrap on the small build
test_dmd_perf         throughput and latency against the targets
test_dmd_scoreboard   the scoreboard itself on model-made traffic and on
                      planted faults, so that it cannot pass everything
test_dmd_same_cycle   every same-cycle rule of the interface on the small build,
                      each pair of events driven into one cycle and the cycle
                      checked at the ports: a push to a full queue with its
                      head's status, a pop with a status posted (FIFO holding
                      one, and empty), RW1C clears of RATE_ERROR, SF_FLAGS and
                      IRQ_STATUS with their set, a NOISE_FLOOR write with the
                      averaging step, a counter write with its increment,
                      CARRIER_EN against pushes and entries, RATE_ERROR against
                      a disable, a push in the cycle of the region's first
                      sample, a push and a marker in the first cycle after
                      reset, disables around a queued request
test_dmd_ring         the ring on the small build: reset at random points of
                      random traffic over 36 seeds and three initial states,
                      regions that end at the newest sample and trackers at
                      the writer at several rates, output holds whose release
                      falls at every cycle within 12 of the overrun threshold
====================  ==========================================================

The throughput test runs 16 carriers at 4 Msample/s each (one sample a cycle
in aggregate) with back-to-back bursts of 32 preamble and 224 data symbols,
8-symbol guards, windows of +-8 symbols, mixed modulations, aligned starts and
no back-pressure. It requires every burst DETECTED, no OVERRUN and TREADY
high throughout. The latency is counted from the cycle the burst's last input
sample is taken (interface specification, Burst life) to the cycle its TLAST
beat is taken.

Formal proofs
-------------

``make formal`` runs three suites of the demodulator beside the decoder's.
Each property is an immediate assertion in a harness and the same property
is a concurrent assertion in the unit, which the tests run in Verilator.

=========  ==========================================  ====================================
suite      properties                                  bound
=========  ==========================================  ====================================
dmd_sched  ``gr_dmd_track_sched`` at 3 carriers with   spacing: unbounded (abc pdr);
           free inputs: no carrier picked or started   cover: depth 24
           twice within 8 cycles, one carrier a
           cycle, picks only for a burst with credit
           and a word reported two cycles earlier,
           starts exactly when the rules allow, a
           ready carrier picked within 3 picks of
           others
dmd_demap  ``gr_dmd_demap`` at 2 carriers, 4-beat      order: bounded, depth 16 (abc bmc3);
           FIFO, free symbol values and LLR scales:    cover: depth 14
           AXI hold, every beat of a carrier's oldest
           open burst, start of burst on the first
           beat only, the expected beats and one
           TLAST a burst, TKEEP and zero lanes, one
           close a burst in carrier order with its
           result and count, closes only with
           close_allow
dmd_plan   ``gr_dmd_plan`` with its status path at 2   order: bounded, depth 22 (abc bmc3);
           carriers, 2 entries a carrier and a         cover: depth 40
           4-entry status FIFO: every status finds
           room, one status a taken entry in the push
           order of its carrier (orphans included), a
           start only for the carrier's oldest entry
           with no burst of the carrier open or owed,
           the status of a started burst only after
           its close and with the close's result and
           count, no symbols in any other status, a
           TLAST close always queued, close_allow
           falling only with a TLAST close
=========  ==========================================  ====================================

Every task has a wall-clock time limit, the ``timeout`` option of its
``.sby`` file, set and measured as for the decoder's tasks (verification
plan of the decoder, Formal proofs).

=================  ==========  ============
task               time limit  CPU time (s)
=================  ==========  ============
dmd_sched spacing  900 s       6
dmd_sched cover    900 s       75
dmd_demap order    900 s       106
dmd_demap cover    900 s       83
dmd_plan order     900 s       78
dmd_plan cover     900 s       25
=================  ==========  ============

The demapper harness checks the zero lanes with free values but no soft
value itself (its cover task ties the values off, which only shortens the
search), and it assumes the plan's rule that a carrier's next burst
starts only after the previous close. The plan harness proves that rule
from the other side.

In the plan harness, a push carries its source's place in the push order as
its tag, so that a lost, repeated or reordered status shows as a wrong tag.
Pushes name carrier 0, 1 or 2, and carrier 2 stands for every carrier
outside the build. Pushes never come in two cycles in a row, as they come
from APB access phases. The acquisition engine takes a request only while
idle and answers it with its carrier and slot, with a free detection and
zero estimates. The tracker and the demapper close each started burst once,
with close_allow high, and a DETECTED close delivers symbols. Samples,
ring writes, enables, RATE_ERROR, segment counts, the tracker's ready and
the status FIFO's pops are free. The order task is bounded, because abc pdr
on the same harness did not close within 1,200 s. The cover task
reaches the DETECTED status of a carrier's second entry at step 19, so
depth 22 holds whole burst lives, but a fault that needs more pushes than
fit in 22 cycles is outside the proof. Progress (every entry posts its
status eventually) is not proved.

Mutants
-------

The demodulator has its own table of 30 one-line faults
(``dv/demod/mutants/table.csv``), deliberate test bugs drawn once with shuf
over ``rtl/demod`` by ``dv/mutants/draw.py --block demodulator``, half in
control logic. ``make mutants`` applies each to a copy and runs its test.
27 are killed, DM01 by the demapper testbench. DM19 is proved equivalent by
eqy, and DM24 by eqy at the default of 16 carriers only, with the argument
for smaller builds in ``dv/demod/mutants/waivers.csv``. DM17 (a no-op cast,
whose eqy proof does not finish in the CORDIC's partition) is waived with
its reason in the same file.

What is not covered
-------------------

- The collision bypass of the ring's read ports is reached only by a
  carrier past the rate limit, which no test drives while a search or a
  visit is at the write position, so its branch stays uncovered.
- The plan proof is bounded (see above), and progress is not proved.

Cover points
~~~~~~~~~~~~

Each cover point is an event in the RTL, read by ``make coverage`` from the
coverage data of the line that holds the given source text, in the same way
as the decoder's. It counts when that line was executed, or when its
condition was taken or not taken. The file names are relative to
``rtl/demod``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 16 30 8

   * - id
     - event
     - file
     - source line
     - counts when
   * - DC1
     - A burst that ends early after a beat entered the output FIFO gets a
       closing beat.
     - gr_dmd_demap.sv
     - ``if (started) begin``
     - taken
   * - DC2
     - A burst that ends early without any beat closes without one.
     - gr_dmd_demap.sv
     - ``if (!silent_go) begin``
     - not taken
   * - DC3
     - The tracker finds a burst overrun by the ring.
     - gr_dmd_track_sched.sv
     - ``end else if (active_q[c] && !ending_q[c] && overrun[c]) begin``
     - taken
   * - DC4
     - An abort ends a tracked burst.
     - gr_dmd_track_sched.sv
     - ``end else if (active_q[c] && !ending_q[c] && abort_here) begin``
     - taken
   * - DC5
     - A peak at the window edge clamps the timing fraction.
     - gr_dmd_acq_frac.sv
     - ``end else if (clamp_q) begin``
     - taken
   * - DC6
     - Software loads a carrier's noise floor.
     - gr_dmd_acq_noise.sv
     - ``end else if (noise_write_valid_i && noise_write_i.carrier == carrier_t'(carrier)) begin``
     - taken
   * - DC7
     - An entry ends at the head as LATE or CONFIG_ERROR.
     - gr_dmd_plan_queue.sv
     - ``result_value <= legal ? ResLate : ResConfigError;``
     - executed
   * - DC8
     - Two samples of one carrier arrive less than 8 cycles apart.
     - gr_dmd_mf.sv
     - ``if (in_valid_i && rate_hit) rate_error_q[in_sample_i.carrier] <= 1'b1;``
     - taken
