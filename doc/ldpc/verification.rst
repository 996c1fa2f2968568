LDPC decoder verification
=========================

The decoder is checked against one reference, the NumPy model in
``dv/ldpc/model`` (package ``gr_ldpc_model``). The model and the tests were
written from the decoder's algorithm and interface specifications, not from
the RTL. The model decodes layered min-sum bit for bit and, on request,
returns every a-posteriori write-back in order (iteration, layer, column and
the Z new values in natural order). It also checks code-table writes as the
slot does, encodes random codewords of any legal code from the null space of
H, adds BPSK and AWGN noise, and packs input beats, output beats and status
words. Expected values come only from the model and, for the timing rules,
from the interface specification.

Testbench
---------

The top-level tests drive ``gr_ldpc_dec`` at its default build (96 lanes)
from cocotb on Verilator. All test modules share one build (``ldpc_top``)
with assertions on, ``--x-assign unique``, ``--x-initial unique`` and random
initial values, so no test passes on a lucky initial state. Reset falls just
after time zero, every test starts with a reset, and its first access (a read
of ID) completes in the first cycle after reset. A cycle watchdog fails a
test that hangs.

The library ``dv/ldpc/top/ldpc_lib.py`` contains these parts:

===================  ==========================================================
part                 role
===================  ==========================================================
APB port             cocotbext-apb master and a monitor that records every
                     transfer with its PSLVERR, read data and wait states;
                     accesses driven by hand for a chosen cycle
code loader          CODE_SEL, CODE_DESC, CODE_ENTRY and CODE_COMMIT, mirrored
                     on the model's slot, with CODE_STATE compared after the
                     load or after every write
input driver         beats with the tag and start of frame in TUSER, random
                     valid gaps, noise in the unused lanes of a last beat, a
                     record of every beat taken
output monitor       random TREADY or a hold, the AXI hold rule, no beat in
                     reset, beats grouped into jobs by TLAST
write-back monitor   ``u_core.obs_wb_*``, one record a write-back
status poller        STATE level, then STAT_POP, in the background
scoreboard           statuses in push order, every beat of every job (all 64
                     bits of TDATA, TKEEP, TUSER, TLAST), and each job's
                     write-backs one by one against the model's trace; a job
                     dropped by an abort must have written a prefix of its
                     trace
===================  ==========================================================

A mismatch names the test's seed, the job (tag, sequence number, slot,
code, iteration limit, scale, offset, early stop) and the first wrong
write-back with its iteration, layer, column and row, or the first wrong beat
with its first wrong bit, or the first wrong status word. The counters are
compared with the statuses popped and the refusals and discards the test
expects.

Tests
-----

The tests are in ``dv/ldpc/top`` and run under ``make test``. Seeds are
fixed, so a run repeats exactly.

========================  ===========================  ==========================================
module                    test                         checks
========================  ===========================  ==========================================
test_ldpc_jobs            random_codes                 20 random codes over the whole table
                                                       range with random iteration limit,
                                                       early stop, scale and offset, input gaps
                                                       and output back-pressure; the corners
                                                       below must all be reached
                          reference_codes              the four reference codes at Z = 96,
                                                       eight iterations, early stop on and off
                          extreme_inputs               saturated codewords, all-zero, all +127
                                                       and all -128 frames, random values,
                                                       the limit of 32 iterations, scale 1
                                                       with offset 15, scale 16
                          switching_jobs               14 back-to-back jobs that change code, Z,
                                                       scale, offset and iteration limit every
                                                       job
                          out_of_order                 a short job overtakes a long one, with
                                                       and without early stop; output in push
                                                       order
                          output_backpressure          80 % back-pressure, then the output held
                                                       for 4,000 cycles while jobs decode
test_ldpc_review          early_stop_each_iteration    L1, see the design review
                          abort_in_layer               L2
                          early_stop_then_short_job    L2
                          descriptor_rewrite           L3
                          commit_open_layer            L3
                          odd_k                        L5
test_ldpc_code            registers                    reset values, read-back masks, read-only
                                                       and write-only registers, unmapped,
                                                       unaligned and partial-strobe accesses,
                                                       the interrupt, counter clear
                          code_rules                   every descriptor field out of range, no
                                                       descriptor since reset, each rule 1 to 10
                                                       broken alone with CODE_STATE after every
                                                       write, the lowest and the first rule,
                                                       129 entries, CODE_SLOTS, CODE_INVALID,
                                                       jobs on the broken slots
                          code_write_in_use            CODE_DESC, CODE_ENTRY and CODE_COMMIT
                                                       refused with jobs queued and nothing
                                                       changed, the job count, other slots
                                                       writable
                          config_errors                each CONFIG_ERROR cause alone (EMPTY and
                                                       INVALID slot, limit 0, 33 and 63, scale
                                                       0, 17 and 31), each followed by a legal
                                                       job
test_ldpc_stream          push_refused                 full queue, pending tag, no sequence
                                                       number taken, a tag free again once its
                                                       frame loads
                          input_framing                INPUT_SHORT by TLAST and by start of
                                                       frame, a one-beat frame, INPUT_LONG by
                                                       TLAST, by start of frame and past a
                                                       partly filled beat
                          missing_frames               INPUT_MISSING for two jobs, the skipped
                                                       frame discarded later, a frame for a job
                                                       that setup rejects next
                          discarded_frames             unknown tags and a run without start of
                                                       frame, CNT_DISCARDED, FRAME_DISCARDED
                          status_fifo_full             20 jobs with the status FIFO full, no
                                                       status lost, order kept
                          random_traffic               four batches of 12 jobs with random
                                                       illegal contexts and random framing
                                                       faults (short, long, missing, unknown
                                                       tag, cut by start of frame), input gaps
                                                       and back-pressure
test_ldpc_abort           abort_cases                  abort while idle, while a frame loads,
                                                       while decoding with retired, rejected,
                                                       loaded and queued jobs, and after a job
                                                       finished decoding with its output held,
                                                       a push two cycles after the abort write
                          reset_mid_traffic            reset with frames loading, decoding and
                                                       waiting for output and a code half
                                                       loaded; every register and slot at its
                                                       reset value, the cut frame's tail
                                                       discarded as one frame
                          reset_sweep                  resets at six points of mixed traffic
                                                       with gaps and back-pressure, each
                                                       followed by a new load and job
                          first_cycle_after_reset      an access held over reset, a write and a
                                                       push in the first cycle, a frame offered
                                                       from reset on
test_ldpc_same_cycle      discard_same_cycle           CNT_DISCARDED cleared and FRAME_DISCARDED
                                                       written with one at offsets -2 to +4
                                                       cycles from a discard
                          push_pending_same_cycle      a push with the tag of a frame whose
                                                       first beat is taken at offsets -2 to +4
                          abort_at_finish              aborts one cycle apart around a frame's
                                                       last write-back
                          code_write_at_status         code writes one cycle apart around a
                                                       job's last beat and status
test_ldpc_perf            throughput, latency          the targets below
test_ldpc_scoreboard      planted_faults               the scoreboard fails a changed
                                                       write-back value and column, a missing
                                                       and an extra write-back, a pad bit,
                                                       TKEEP, a status bit and a tag
test_ldpc_corners         code_counters                33 and 48 closed layers against mb 1 and
                                                       16, an open layer of 40 entries, each
                                                       table write on a slot never described,
                                                       EMPTY, VALID and INVALID
                          counter_saturation           the four counters preset two below all
                                                       ones, counted past them, cleared and
                                                       counted again
                          every_z                      one job for every Z from 1 to 96 with
                                                       K = Z, so every length of the last
                                                       output beat, under fixed TVALID and
                                                       TREADY patterns
                          punctured_gearbox            three punctured columns with a whole, a
                                                       short and a long frame for every Z mod 8
                          full_queue_head_leaves       a push with the queue full at offsets -2
                                                       to +4 cycles from the head job's frame
                                                       start
                          abort_front_states           abort with four contexts queued behind a
                                                       waiting head, while the excess of a long
                                                       frame or an unknown frame drains, and
                                                       while a short frame is zero-filled
                          reset_in_access              reset asserted in the access phase of a
                                                       write, which never completes
========================  ===========================  ==========================================

Cover points
------------

Each cover point in the table is an event in the RTL, read by ``make
coverage`` from the coverage data of the line that holds the given source
text, in the same way as the decoder's. It counts when that line was
executed, or when its condition was taken or not taken. The file names are
relative to ``rtl/ldpc``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 16 30 8

   * - id
     - event
     - file
     - source line
     - counts when
   * - LC1
     - A frame reaches the end of an iteration whose stop test counts and
       waits for its write-backs.
     - gr_ldpc_frame.sv
     - ``if (counts) begin``
     - taken
   * - LC2
     - With early stop set, an iteration fails the stop test and the frame
       goes on to the next one.
     - gr_ldpc_frame.sv
     - ``end else if ((job_q.ctx.early_stop && !fail_q) || last_iteration) begin``
     - not taken
   * - LC3
     - An abort finishes a running frame once its open layer has drained.
     - gr_ldpc_frame.sv
     - ``end else if (abort_i && !layer_open_o && drained) begin``
     - taken
   * - LC4
     - A frame's TLAST comes before its last column is complete.
     - gr_ldpc_gearbox.sv
     - ``if (beat_used && beat_q.last && !(write && last_col)) ended_q <= 1'b1;``
     - taken
   * - LC5
     - An entry repeats a column of its layer (rule 5).
     - gr_ldpc_code.sv
     - ``end else if (current.layer_columns[new_entry.column]) begin``
     - taken
   * - LC6
     - A commit finds a column in no layer (rule 10).
     - gr_ldpc_code.sv
     - ``end else if ((current.used_columns | outside_code) != '1) begin``
     - taken
   * - LC7
     - A decoded job dropped by an abort retires without output.
     - gr_ldpc_out.sv
     - ``if (result.aborted) begin``
     - taken

Conditions asserted by the tests
--------------------------------

Each of the following is asserted by the test that must reach it, so a
change of seed or code that misses one fails the test:

- random codes with Z = 1, Z = 96, an odd and a prime Z, layers of degree 2
  and 24, shifts 0 and Z - 1, p = 0 to 3, 128 entries, 16 layers and 32
  columns (random_codes),
- early stop at every iteration from 1 to 8 and no stop, with another frame
  in flight during each job but the last (early_stop_each_iteration),
- a short job whose last write-back comes before that of the long job ahead
  of it (out_of_order),
- a refused push when the queue level reads 16 (push_refused),
- every framing fault and an illegal context in random traffic
  (random_traffic),
- a register write and a discard, and a push and a frame start, in one cycle
  (test_ldpc_same_cycle), and a single switch of outcome along each sweep,
- a refused push with the queue full in the cycle the head job's frame starts
  (full_queue_head_leaves),
- an abort while the zero fill of a short frame is in progress
  (abort_front_states),
- two early stops counted with CNT_EARLY at the top (counter_saturation),
- K = Z for every Z from 1 to 96 (every_z).

Performance
-----------

Both figures are measured at the ports by ``make test``
(``dv/ldpc/top/test_ldpc_perf.py``) with the rate-1/2 reference code at
Z = 96 (K = 1,152), eight iterations and early stop off.

==========  ================================================  ===============  ===========
figure      conditions                                        target           measured
==========  ================================================  ===============  ===========
throughput  10 back-to-back jobs, no gaps, no back-pressure,  >= 90 Mbit/s     111.0 Mbit/s
            last beats of jobs 2 to 8 at 64 MHz                                (664.5 cycles
                                                                               a frame)
latency     the job alone, last input beat taken to last      <= 2,000 cycles  1,207 cycles
            output beat taken
==========  ================================================  ===============  ===========

Two frames share the core and finish close together, so the throughput is
taken over whole pairs of frames.

What is not covered
-------------------

- Counter saturation from the ports, which needs 2^32 events. The test
  ``counter_saturation`` loads the counters two below all ones through the
  simulator and counts past the top from there.
- An abort during a code-table load. The interface specification says that
  an abort does not touch the code table, and no test checks it.
- An abort while a start-of-frame beat is held for the head job. The
  specification does not say whether the rest of that frame counts as
  discarded, and no test checks it.
- The cycle in which ``irq_o`` follows IRQ_STATUS. The tests read it two
  cycles after the event.
- Builds other than 96 lanes at the top level.
- Decoding accuracy, which ``make accuracy-ldpc`` measures on the model.
