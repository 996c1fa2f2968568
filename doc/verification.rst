Verification
============

Every check of the block compares the RTL with one reference, the NumPy
fixed-point transaction model (``dv/model``), which was written from the
algorithm and interface specifications. The tests are cocotb testbenches on
Verilator. Unit testbenches drive one unit or a small group of units at its
own ports, and the top-level tests drive the payload top through APB and the
AXI4-Stream ports with cocotbext-apb and cocotbext-axi. Expected decoded bits
and per-half exchange words come from the model, or from an independent
computation in the test, never from the design.

Every simulation is built with assertions on and with ``--x-assign unique``
and ``--x-initial unique``, so that variables and X values start from the
seed. Reset is held from time zero. The concurrent assertions at the end of
each RTL module run in every unit and top-level test.

Unit tests
----------

The unit tests are in ``dv/units`` and run with ``make test``.

==================  =========================  ================================================
test                unit under test            checks
==================  =========================  ================================================
test_acs            gr_acs_array, gr_tb_pair   radix-2x2 ACS and traceback pair against the
                                               model over the whole metric range, table edges,
                                               long recursions across normalization wrap
test_siso_window    gr_siso_window (W = 1, 8,  one window over several halves against the
                    16)                        model, zero input, clean codewords, stalls,
                                               abort and reset in mid-half, full-rate timing
test_ilv_agen       gr_ilv_agen (W = 1, 8,     the specification's ARP example, every legal
                    16)                        N up to 64, random jobs with ready gaps, abort
test_job_setup      gr_job_setup (W = 1, 8,    legality rules at their limits, derived
                    16)                        constants, push order, abort in every stage,
                                               reset in mid-setup
test_ext_mem        gr_ext_mem (W = 4)         contention-free and contended halves, random
                                               streams, the W_eff - 1 stall bound reached,
                                               flush in mid-half
test_iter_ctrl      gr_iter_ctrl,              halves, barrier, stop test with and without
                    gr_crc_combine             CRC, pipelined jobs, abort in decode
test_depuncture     gr_depuncture,             pairing and framing rules, every mask length,
                    gr_input_mem (W = 1, 4)    TREADY rule, buffer ownership, loader rate,
                                               abort in mid-burst
test_apb_regs       gr_apb_regs, gr_ctx_queue  register map, push and pending tags, status
                                               pop, counters, abort marking, access in reset
test_out_stage      gr_out_stage               decoded stream and status against random jobs
                                               with backpressure, output rate
test_encoder        gr_encoder                 every N mod 7 residue, masks, back-to-back
                                               jobs, reset in mid-codeword, throughput
test_fifo           gr_fifo                    flop and RAM variants, full and empty,
                                               random traffic with reset
test_ram            gr_ram_1p, gr_ram_2p       flop arrays and SRAM macro tilings with
                                               their PDK models
test_rr_arb         gr_rr_arb (N = 1, 2, 5,    grant order and the N - 1 wait bound
                    16)
test_rst_sync       gr_rst_sync                asynchronous assertion, release on the second
                                               edge
==================  =========================  ================================================

Top-level tests
---------------

The top-level tests are in ``dv/top``. They run on the payload top with one
window and with eight windows, and check decoded bits, statuses and the
exchange words of every half against the model.

==================  ================================================================
test                checks
==================  ================================================================
test_top_jobs       random legal jobs over the parameter range and every N mod 7
                    residue, back-to-back jobs that switch length, mask,
                    permutation and algorithm, saturated and all-punctured inputs,
                    every legality rule, the ARP example, the CRC of an all-zero
                    block, re-encoded output
test_top_stream     framing (early and late TLAST, foreign tag, start of burst in
                    mid-burst, stray beats) and burst pairing
test_top_control    registers and counters, abort in every stage, reset in
                    mid-burst with an APB access held over it, reset in
                    mid-decode, reuse of a tag after reset, status backlog
test_top_abort      aborts one cycle apart, from late in one job's last half into
                    the first half of the job behind it (one and eight windows),
                    so one of them falls on each controller state in between
test_top_loopback   data re-encoded by the block, passed through AWGN in NumPy and
                    decoded back, encoder backpressure
test_top_perf       throughput and latency of the one-window build
test_top_w8         window legality at N = 4096, latency and throughput against
                    the targets, contended and contention-free jobs back to back
test_gw_jobs        gateway top at 16 windows: random legal jobs over the whole
                    range with input lengths short of, equal to and past K, status
                    words in memory and in the FIFO, output bytes and nothing else
                    written, input beats read exactly once and the excess never,
                    back-to-back jobs with rejected descriptors, ring sizes 2 and
                    256 with wrap, a ring refilled while running, rejected and
                    aborted jobs posting in push order
test_gw_errors      SLVERR and DECERR on descriptor reads (retry), on input reads
                    in mid-burst, on output writes and on status writes
test_gw_control     ring registers, RING_ENABLE before any RING_SIZE write,
                    refused CTX_PUSH, rejected and K = 0
                    descriptors never read, input lengths, POST clear, QUIESCE
                    before reset, abort while loading and with the output held,
                    reset with transactions in flight
test_gw_perf        throughput and latency of the gateway build against the
                    targets
test_gw_small       the gateway built with two windows: every test above except
                    throughput and latency, and input read errors, for short
                    mutant builds
==================  ================================================================

The gateway tests take the window count from the testbench and check it in
the BUILD register. They size their jobs to it, so the same tests run at 16
and at two windows.
They attach the AXI port to a memory model built on cocotbext-axi.
It answers reads after a fixed or random latency, interleaves the beats of the
two read IDs, stalls every channel at random and returns SLVERR or DECERR for
chosen address ranges. The throughput figure is the longest interval between
the last output beats of consecutive jobs, from the third job on, for
back-to-back identical jobs at N = 2,048, six iterations, W\ :sub:`job` = 16,
contention-free parameters, the rate 1/2 mask and early stop off. The memory
then returns the first R beat 32 cycles after the AR handshake and B 8 cycles
after WLAST, with no stalls. The latency is counted from the handshake of the
job's last input beat (R, RID 1) to that of the W beat holding its last
decoded bit, at N = 48, eight iterations and W\ :sub:`job` = 16, with a CRC
stop test that never passes and the block idle when the job starts.

The corner cases that the requirements name are covered as follows.

============================================  ======================================
corner case                                   tests
============================================  ======================================
every N mod 7 residue                         test_encoder, test_top_jobs,
                                              test_top_loopback, test_top_w8
contended interleaver parameters              test_ext_mem, test_top_w8, formal
                                              ext_mem suite
saturated and all-punctured inputs            test_acs, test_depuncture,
                                              test_top_jobs
back-to-back jobs that switch length, mask    test_top_jobs, test_iter_ctrl,
and algorithm                                 test_encoder
abort and reset in mid-burst                  test_depuncture, test_siso_window,
                                              test_top_control, test_top_abort
============================================  ======================================

Formal proofs
-------------

SymbiYosys proves the interleaver, the extrinsic memory and the gateway DMA
at small sizes, in the suites ``formal/agen``, ``formal/ext_mem``,
``formal/dma_rd`` and ``formal/dma_wr``. The harnesses hold immediate
assertions only. Each property is also written as concurrent SVA in the RTL
(the right-hand column), and those assertions run in every simulation.

The interleaver harness instantiates one address generator per window and
leaves P0 to P3 and the window count free under the legality rules of the
algorithm specification. One free couple is watched. A bounded run of N + 4
cycles covers the whole job, because every window has finished by cycle
N + 1. The extrinsic memory harness has four windows and banks of four
words, a free window count of 1 to 4, and free request streams on every
port.

The DMA harnesses put the units against a free AXI slave that obeys the
protocol: any latency on every channel, R beats of the two IDs interleaved
in any way, B responses of the two IDs in any order, and an error on any R
beat or B response. The units are built smaller than in the gateway, through
parameters whose defaults are the gateway's sizes:

- ``dma_rd`` holds ``gr_dma_rd`` and ``gr_dma_rd_port`` with two input
  bursts outstanding, bursts of up to 4 beats and a buffer of 8 beats.
  A model of the descriptor reader keeps one 4-beat read in flight. A model
  of the loader holds its request until it takes the job's first beat or an
  abort drops the job, and raises the next one only after the job's last
  value and only for a slot that was allocated again. Lengths and K are
  free up to 255 bytes, aborts and QUIESCE come at any cycle, and the loader
  stalls at random. Every input beat carries the generation of its job and
  its index in the job, so the harness can tell whose beat it sees.
- ``dma_wr`` holds ``gr_dma_wr``, ``gr_dma_status`` and ``gr_dma_wr_port``
  with bursts of up to 4 beats, two output bursts and two status writes
  without a response and a steering FIFO of 4. A model of the output stage
  sends jobs in order, each a decoded stream of 1 to 8 beats followed by its
  status, or a status alone.

The ``beats`` and ``drain`` tasks of ``dma_wr`` assume the accounting
properties that its ``counts`` task proves, so that induction need not find
them again. The QUIESCE tasks let the slave answer at once from the QUIESCE
cycle on. It takes every address and W beat and returns an R beat or a B
response in every cycle in which one is owed. The bounds then follow:

- The read side is idle at the latest BURSTS x MAX_BEATS + 4 cycles after
  the QUIESCE cycle (12 in the harness, 68 in the gateway).
- On the write side, the beats and responses still owed, with an address on
  the bus counted as its beats and its response, fall in every cycle.
  DMA_IDLE therefore rises at most OPEN_BURSTS x (MAX_BEATS + 1) +
  2 x STATUS_WRITES + 1 cycles after the QUIESCE cycle (15 in the harness,
  145 in the gateway).

Where a DMA proof compares a count with the slave's record, the SVA in the
RTL checks what the unit can see alone: the count's bounds, that it is zero
exactly when its partner count is, and that it never steps below zero. The
exact counts are proved only.

In simulation, ``a_idle_after_drain`` counts only the cycles after QUIESCE
in which the slave held nothing up, and expects DMA_IDLE once 145 such
cycles have passed.

The DMA harnesses leave some things out:

- Reset is applied once, at the start. Reset in mid-traffic is covered by
  the gateway tests only.
- ``gr_dma_desc`` and the slot table are replaced by models. The slot
  table gives each job free addresses and lengths.
- Two rules of the system are assumed rather than proved. A slot is never
  allocated again while the loader still requests it, which holds because
  a slot returns only after its status is written. The loader never binds
  a beat that an abort left in the reader's output register to a new job
  of the same slot. This relies on the loader taking that beat before it
  arms a job of the same slot, which no proof covers.
- Data is checked only through the job and beat index that each input beat
  carries. Decoded bits and status words are checked by the gateway tests.

.. list-table::
   :header-rows: 1
   :widths: 16 38 18 28

   * - task
     - property
     - bound
     - SVA in the RTL
   * - agen order, W = 4 and N = 16, 20, 24, 32, W = 1 and N = 40, 64, 72
     - Every address lies in its window's bank and block, no couple is read
       twice, and every window reads exactly its length, so the addresses of
       a half form a permutation.
     - bounded, depth N + 4
     - ``a_no_repeat``, ``a_window_length``, ``a_offset_in_window``,
       ``a_bank_in_range``, ``a_couple_in_block`` (gr_ilv_agen), and the
       no-repeat check over all windows in the ``tb_agen`` testbench
   * - agen cover, W = 4 and N = 24, W = 1 and N = 64
     - A complete interleaved job is reachable with two or more windows
       (W = 4) and with a window longer than a sub-window (W = 1), so the
       assumptions leave the interesting jobs in.
     - cover, depth N + 4
     - none
   * - agen hold
     - Without start, abort or a taken address, no register of the generator
       changes, so the address order does not depend on ready.
     - unbounded, k-induction with k = 2
     - ``a_state_holds_without_take``, ``a_hold_until_taken``
   * - ext_mem writes
     - A watched accepted write leaves its queue exactly once, with its own
       address, before the memory reports idle.
     - bounded, depth 20
     - ``a_wr_exactly_once`` (gr_ext_xbar)
   * - ext_mem ports
     - Every bank port writes exactly the head granted to it, and no bank is
       granted to two windows.
     - bounded, depth 20
     - ``a_wr_grant_onehot``, ``a_rd_grant_onehot``, ``a_wr_grant_from_head``
   * - ext_mem reads
     - Reads return in order, each with the word of its own address, and no
       response comes without an outstanding read.
     - bounded, depth 20
     - ``a_rd_in_order_count``, ``a_rd_fixed_latency``
   * - ext_mem stall
     - Every queue head is granted within W_eff - 1 cycles.
     - unbounded (abc pdr)
     - ``a_rd_stall_bound``, ``a_wr_stall_bound``
   * - dma_rd counts
     - Every R beat of an input read was reserved, the buffer never holds
       more than it promised, and RREADY is high while a beat is owed. The
       reserved beats and the outstanding bursts of the reader and of the
       port equal those the slave still owes. Every started input job ends
       exactly once. Under QUIESCE no new address is shown, and the port
       is idle only when nothing is owed.
     - unbounded (abc pdr)
     - ``a_reserved_covers_beat``, ``a_buffer_room``, ``a_credit_bound``,
       ``a_reserved_with_bursts``, ``a_bursts_bound``,
       ``a_burst_end_expected``, ``a_discard_bound``, ``a_job_ends_once``
       (gr_dma_rd), ``a_rready_while_owed``, ``a_response_expected``,
       ``a_burst_bound``, ``a_no_new_address_in_quiesce``,
       ``a_idle_nothing_owed`` (gr_dma_rd_port),
       ``a_no_read_address_in_quiesce`` (gr_dma)
   * - dma_rd jobs
     - The skip count equals the bursts of dropped jobs still outstanding.
       After a read error or an abort no beat of the dropped job is kept or
       sent to the loader. A job sends its own beats in order and all of
       its data, and the beats removed after an abort are never those of a
       job started later.
     - bounded, depth 18
     - ``a_skip_bound``, ``a_keep_owed``, ``a_discard_only_old``,
       ``a_send_only_fresh``, ``a_job_data_complete`` (gr_dma_rd)
   * - dma_rd drain
     - With the slave answering from QUIESCE on, the read port is idle 12
       cycles after the QUIESCE cycle.
     - unbounded (abc pdr)
     - ``a_idle_after_drain`` (gr_dma)
   * - dma_rd cover
     - An abort whose buffered beats are still being removed when the next
       job starts, a read error with bursts still to skip, two bursts to
       skip, a fully promised buffer and an idle port with a read left
       inside the reader under QUIESCE are all reachable.
     - cover, depth 16
     - none
   * - dma_wr counts
     - Every address gets exactly one response, counted by its own
       requester. The outstanding addresses, the W beats owed and the
       steering FIFO of the port, and the open bursts of both writers,
       equal those of the slave's record, and W goes to the requester of
       the oldest address. Under QUIESCE no new address is shown, and the
       port is idle only when nothing is owed.
     - unbounded (abc pdr)
     - ``a_b_expected``, ``a_owed_with_steer``, ``a_outstanding_bound``,
       ``a_owed_bound``, ``a_steer_room``, ``a_w_after_address``,
       ``a_idle_nothing_owed`` (gr_dma_wr_port), ``a_b_expected``,
       ``a_b_after_w`` (gr_dma_wr), ``a_b_expected``, ``a_answers_bound``
       (gr_dma_status), ``a_no_write_address_in_quiesce`` (gr_dma)
   * - dma_wr beats
     - Every address gets exactly its beats, with WLAST on the last.
     - unbounded, k-induction with k = 4
     - ``a_wlast_count`` (gr_dma_wr_port)
   * - dma_wr jobs
     - Every decoded job gets exactly one completion, which finds room in
       its FIFO, and its status is written only after it.
     - bounded, depth 24
     - ``a_done_once`` (gr_dma_wr), ``a_done_room``,
       ``a_decoded_after_done`` (gr_dma_status)
   * - dma_wr drain
     - With the slave answering from QUIESCE on, the work left falls in
       every cycle and the write port is idle 15 cycles after the QUIESCE
       cycle.
     - unbounded, k-induction with k = 4
     - ``a_idle_after_drain`` (gr_dma)
   * - dma_wr cover
     - Both output bursts open with a status write outstanding, an idle
       port under QUIESCE after two decoded jobs, a failed write reported
       in a post, and three bursts in the steering FIFO are all reachable.
     - cover, depth 20
     - none

Every task has a wall-clock time limit, the ``timeout`` option of its
``.sby`` file, and a task past it ends in TIMEOUT and fails. The limit is
900 s, at least four times the CPU time of the task, so that it holds on a
2-core machine that runs the proofs beside the simulations.
``agen order_w1_n72`` has 3,600 s, because it took 1,088 s of wall time for
its 190 s of CPU time in a CI run under a load average of about 20. The
other CPU times below were measured with ``make formal`` on an 8-core
machine under a load average of 10 to 25 from other jobs. Under such a load
a task can still pass its limit, and the run then fails.

=================  ==========  ============
task               time limit  CPU time (s)
=================  ==========  ============
agen order_w4_n16  900 s       15
agen order_w4_n20  900 s       110
agen order_w4_n24  900 s       128
agen order_w4_n32  900 s       102
agen order_w1_n40  900 s       61
agen order_w1_n64  900 s       12
agen order_w1_n72  3600 s      190
agen cover_w4_n24  900 s       6
agen cover_w1_n64  900 s       4
agen hold          900 s       0
ext_mem writes     900 s       208
ext_mem ports      900 s       79
ext_mem reads      900 s       33
ext_mem stall      900 s       19
dma_rd counts      900 s       8
dma_rd jobs        900 s       182
dma_rd drain       900 s       11
dma_rd cover       900 s       2
dma_wr counts      900 s       55
dma_wr beats       900 s       1
dma_wr jobs        900 s       151
dma_wr drain       900 s       1
dma_wr cover       900 s       16
=================  ==========  ============

Coverage
--------

``make coverage`` runs the unit and top-level tests with Verilator line and
user coverage (``--coverage-line --coverage-user``), merges the data of
every test with ``verilator_coverage`` and reports each file of ``rtl/``. CI
runs ``make test-coverage`` instead of ``make test`` and ``make coverage``.
It runs every test of ``make test``, model tests included, once with
coverage and assertions on, and fails on a failing test as well as on the
coverage checks below, so the test verdict and the coverage figures come
from the same simulations. Testbench code is not counted. A line counts when
any coverage point on it was hit in any build. A branch is one arm of an
``if``, ``else``, ``case`` item or ``?:``, and counts when it was taken in
any build or instance. The target is 90 % of lines and 90 % of branches over
``rtl/``, and every cover point below must be hit. A miss fails the run.

Exclusions are listed with their reasons in ``dv/coverage/exclusions.txt``.
We exclude only code that is never part of the netlist or never runs:

- assertion code inside ```ifndef SYNTHESIS``,
- constant functions that are called only at elaboration,
- the ``default`` arms of state machines whose register can hold only the
  named states.

The SRAM models of the PDK are not instrumented (``exclusions.vlt``).

Verilator 5.052 does not count an ``if`` arm or ``case`` item whose body is
a ``return`` statement, so those arms read as missed whether they ran or
not. This affects ``max_star_lut`` in the package, ``couple_step`` and
``wrap_add`` in ``gr_encoder`` and ``sat10`` in ``gr_llr``. They are not
excluded and stay in the figures as misses.

The last run gave the figures below. Every other file of ``rtl/`` reaches
100 % of lines and branches, apart from ``gr_acs_array``, ``gr_ctc_engine``,
``gr_ctc_gateway``, ``gr_ctc_payload``, ``gr_ext_mem`` and
``gr_siso_window``, which hold only instances and continuous assignments and
have no coverage points.

==============  ===============  ===============  ====================================
file            lines            branches         missed
==============  ===============  ===============  ====================================
gr_ctc_pkg.sv   25/32 (78.1 %)   0/7 (0.0 %)      ``max_star_lut`` arms (return)
gr_encoder.sv   79/83 (95.2 %)   32/38 (84.2 %)   ``couple_step`` and ``wrap_add``
                                                  arms (return)
gr_llr.sv       133/133 (100 %)  33/35 (94.3 %)   ``sat10`` arms (return)
gr_dma_desc.sv  84/86 (97.7 %)   43/46 (93.5 %)   ``default`` arms of the fetch state
                                                  machine and of its state decode
total           2439/2452        1158/1176
                (99.5 %)         (98.5 %)
==============  ===============  ===============  ====================================

All 16 cover points were hit. The rarest were C15 (31 illegal jobs found
after the engines), C13 (42 aborts while loading) and C8 (71 aborts in
decode).

Cover points
~~~~~~~~~~~~

Each cover point is an event in the RTL, read from the coverage data of the
line that holds the given source text. It counts when that line was executed,
or when its condition was taken or not taken.

.. list-table::
   :header-rows: 1
   :widths: 6 40 16 30 8

   * - id
     - event
     - file
     - source line
     - counts when
   * - C1
     - A read head waits for a bank that another window holds.
     - gr_ext_xbar.sv
     - ``rd_wait_q <= (rd_head_valid[w] && !rd_grant[w] && !rd_flush)``
     - taken
   * - C2
     - A write head waits for a bank that another window holds.
     - gr_ext_xbar.sv
     - ``wr_wait_q <= (wr_head_valid[w] && !wr_grant[w])``
     - taken
   * - C3
     - An abort flushes the extrinsic memory.
     - gr_ext_xbar.sv
     - ``if (flush_i) begin``
     - taken
   * - C4
     - A job waits for a free decision buffer or a drained memory.
     - gr_iter_ctrl.sv
     - ``if (buffer_free && ext_idle_i) state_d = StStart;``
     - not taken
   * - C5
     - The hard decisions agree and the job stops early without a CRC.
     - gr_iter_ctrl.sv
     - ``finish_early = 1'b1;``
     - executed
   * - C6
     - The stop test starts a CRC check.
     - gr_iter_ctrl.sv
     - ``crc_start_o = 1'b1;``
     - executed
   * - C7
     - A job runs all its iterations.
     - gr_iter_ctrl.sv
     - ``finish_natural = 1'b1;``
     - executed
   * - C8
     - A job is aborted while it decodes.
     - gr_iter_ctrl.sv
     - ``job_q.flags.aborted <= 1'b1;``
     - executed
   * - C9
     - A burst ends before its job has all its soft values.
     - gr_depuncture.sv
     - ``if (set_short) load_d.flags.input_short = 1'b1;``
     - taken
   * - C10
     - A burst carries more soft values than its job.
     - gr_depuncture.sv
     - ``if (set_long) load_d.flags.input_long = 1'b1;``
     - taken
   * - C11
     - A job is retired because its burst is missing.
     - gr_depuncture.sv
     - ``head_d.flags.input_missing = 1'b1;``
     - executed
   * - C12
     - A burst with a foreign tag is discarded.
     - gr_depuncture.sv
     - ``discard = 1'b1;``
     - executed
   * - C13
     - An abort arrives while a burst is loading.
     - gr_depuncture.sv
     - ``load_d.flags.aborted = 1'b1;``
     - executed
   * - C14
     - Contexts queued at an abort leave the queue marked.
     - gr_ctx_queue.sv
     - ``aborted_left_q <= aborted_left_q - 1'b1;``
     - executed
   * - C15
     - Job setup finds an illegal job after its engines and rejects it.
     - gr_job_setup.sv
     - ``end else if (state_q == StWait && all_done && !legal) begin``
     - taken
   * - C16
     - The status FIFO is full and the output stage waits.
     - gr_out_stage.sv
     - ``OutStatus: if (status_done) state_q <= OutIdle;``
     - not taken

Runs
----

``make formal`` runs every task of the suites under ``formal/`` in parallel,
one task per core unless ``FORMAL_JOBS`` sets fewer, and fails unless every
task ends in PASS within its time limit. In CI the proofs run beside the
simulations, which run at a lower priority. ``make coverage`` fails on a
failing test, a figure below the target, a missed cover point or an
exclusion that no longer matches the RTL.

==============  ===========================================  ==========
target          result                                       wall time
==============  ===========================================  ==========
make formal     23 of 23 tasks PASS (``FORMAL_JOBS=2``)      831 s
make coverage   86 tests pass, lines 99.5 %, branches        534 s
                98.5 %, 16 of 16 cover points hit
==============  ===========================================  ==========

Both ran on an 8-core machine that other jobs were using at the same time,
so the times are pessimistic. The formal run was held to two tasks at a
time. Its longest tasks are ``ext_mem writes`` and ``dma_rd jobs``, about
200 s each, and the DMA suites add 470 s of task time to the 985 s of the
other two. Tasks start longest first by the times of the previous run.

Coverage counts both builds. The gateway registers and the DMA units are
simulated by the gateway top-level tests at sixteen and at two windows and
by the unit test of the DMA write side.

Mutants
-------

``dv/mutants/table.csv`` holds 38 one-line faults in the RTL. These are
deliberate test bugs, never part of the product. The table is generated by
``dv/mutants/draw.py``, which draws the lines with ``shuf`` from a fixed
random source, 15 in control logic and 15 in datapath, and picks each
fault from a fixed list of operators. The table was committed before any
run. A row that did not build (M05) left the table and one more line was
drawn in its place (M31). The gateway DMA units joined with a later draw
of eight rows (M32 to M39, half in control logic), restricted to those
units with ``--units``. ``make mutants`` applies each row to a copy of
the tree under ``build/mutants`` and runs the test named in its row.

The write side of the DMA runs ``test_dma_wr``. The read side and
``gr_dma`` have no unit test, so their rows run ``test_gw_small``, which
builds the gateway with two windows to keep each mutant build short. It
runs the gateway tests at that size, apart from throughput and latency, and
a test of input read errors of its own.

============  =================================================
result        rows
============  =================================================
killed        36
equivalent    M24, proved by eqy on gr_ctx_queue
waived        M26, reason in ``dv/mutants/waivers.csv``
============  =================================================

M08 survived the first run because no test offered a window an address
after the last one of its half. ``test_siso_window`` now has that case and
kills it.

M37 and M38 survived their first run because no test of the two-window
build returned an input read error. ``test_gw_small`` now does, and with
M38 the failed jobs report no READ_ERROR. M37 only sets the short flag on
an error beat into the loader, which ignores the flag on such a beat, so
nothing changes at the ports. The test watches that internal stream and
checks the rule of the microarchitecture specification (Gateway DMA,
section Input reads) that the flag marks a length under K, which kills
M37.

Gate-level check
----------------

``make gate`` synthesizes a build through the flow at one window (the lint
wrappers ``gr_lint_payload`` and ``gr_lint_gateway`` with ``Windows = 1``)
and runs ``dv/gate/gate_checks.py`` on the netlist in Icarus, with the PDK's
standard-cell and SRAM models and without timing. Every flop starts at X,
and the test first checks that a control output is X before reset, so the
run really starts from X. From the
first clock edge after reset is released, valid, ready, PREADY, PSLVERR, the
interrupt and, in the gateway, every AXI valid and ready output must be
known. The test then decodes one job (N = 48, two iterations, log-MAP,
CRC-16, one window, in the gateway through a four-entry descriptor ring) and
compares the decoded bits and the status with the model. Exchange words are
not visible at the netlist's ports and are not checked. The target runs
outside CI.
