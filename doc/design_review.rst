Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults below, each with its failing case. A second review of the
plan added the cases S1 to S6. Every fix is part of the specification now.
The last column names the test or run that covers the case, or says plainly
that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A job with fewer windows than the build overflows the banks: gateway
       N = 2,048 with W_job = 7 gives L = 296 against 256 couples a bank.
     - high
     - Legality rule L <= N_max / W, otherwise CONFIG_ERROR.
     - ``dv/top/test_top_w8.py`` window_legality (N = 4,096 with W_job = 8 accepted, 7 and 1 rejected), ``dv/units/test_job_setup.py`` at W = 1, 8 and 16, and the model's legality tests
   * - R2
     - Per-job constants had one copy and three users, so job n+1's setup
       changed job n's interleaver in mid-decode.
     - high
     - The job record carries every derived constant and each stage latches
       its own copy at handoff.
     - ``dv/top/test_top_jobs.py`` back_to_back and random_jobs, per-half exchange words against the model
   * - R3
     - Contended reads could return out of order (N = 424, W_job = 8), and
       the stall bound was wrong with several requests queued at one bank.
     - high
     - In-order queues at the window side, only the head bids, fixed read
       latency, round-robin per bank port, bound W_eff - 1 cycles a head
       request.
     - ``dv/units/test_ext_mem.py`` (contended streams, order, worst head wait), ``formal/ext_mem`` (writes, ports, reads, stall), contended jobs in ``dv/top/test_top_w8.py``
   * - R4
     - The ARP formula used P0 as multiplier and offset: N = 48, P0 = 11
       gave pi(0) = pi(1).
     - high
     - pi(j) = (P0 j + Q(j mod 4) + 1) mod N with the permutation rule and a
       worked example in the algorithm specification.
     - ``dv/units/test_ilv_agen.py`` and ``dv/top/test_top_jobs.py`` arp_example, ``formal/agen`` permutation proof, the model's worked-example test
   * - R5
     - The couple swap missed the hard decisions, so jobs ending on an
       interleaved half returned wrong bits at a quarter of the couples.
     - high
     - Every field indexed by the couple's bits is swapped on read and
       write, decisions included.
     - ``dv/top/test_top_jobs.py`` random_jobs (jobs ending on an interleaved half and jobs that stop early)
   * - R6
     - The radix-2x2 ACS loop may not close at 15.6 ns at the slow corner.
     - high
     - ACS built for speed and timed alone before the window; a two-stage
       fallback fixed in advance.
     - ``make timing-acs``: 8.51 ns alone. ``make pnr FLOW_TARGET=grt`` with ``TOP=gr_bwd_proc`` and ``TOP=gr_fwd_proc``: both loops close after global routing at the slow and fast corners, with the speed and with the area mapping (README, Layout). Detailed routing of ``gr_llr`` finished with no DRC violation and positive slack at both corners, and that of the two recursion units was stopped before it converged (README, Layout and known issues)
   * - R7
     - The latency budget left out setup, the stop test and pipeline
       overheads: about 1,100 cycles at N = 48, I = 8.
     - high
     - Setup within 64 cycles, window starts by addition, 20 cycles of
       overhead a half, the stop test bounded by W_eff + 4 cycles.
     - ``dv/top/test_top_w8.py`` latency_w8 (649 cycles), ``dv/top/test_gw_perf.py`` latency (585 cycles)
   * - R8
     - After an abort or reset, bursts shifted onto the wrong jobs for good.
     - high
     - An 8-bit tag per context in TUSER, mismatching bursts discarded and
       counted, rejected jobs consume no input.
     - ``dv/top/test_top_control.py`` abort, reset_mid_burst, and ``dv/top/test_top_stream.py`` framing
   * - R9
     - An AXI error response left the gateway's input stream without TLAST,
       and the job never left load.
     - high
     - The DMA closes the stream on a read error and the error travels with
       the job. Write and descriptor errors are reported.
     - ``dv/top/test_gw_errors.py`` r9_read_error_mid_burst, write_errors, desc_read_error
   * - R10
     - Statuses of aborted and rejected jobs overtook an earlier job held in
       output, and software matched them to the wrong jobs.
     - medium
     - Tag and sequence number in every status. Dropped and rejected jobs
       travel as empty records and post in order.
     - ``dv/top/test_top_control.py`` abort (output held, queue full) and status_backlog,
       ``dv/top/test_gw_jobs.py`` status_order
   * - S1
     - A zero-beat or rejected job at the head compared its tag with the next
       job's waiting burst and discarded it.
     - high
     - TREADY stays low until the head job has passed setup and expects at
       least one value. Zero-beat and rejected jobs never touch the stream.
     - ``dv/top/test_top_stream.py`` pairing
   * - S2
     - A rejected descriptor's input read filled the gateway DMA's buffer and
       blocked the read channel for good.
     - high
     - The DMA reads a job's input only after setup has accepted the job and
       found K >= 1.
     - ``dv/top/test_gw_control.py`` s2_rejected_descriptor
   * - S3
     - One missing burst made every later burst mismatch its head job, so
       every later job was lost until an abort.
     - high
     - Pending tags are unique. A burst whose tag belongs to a later pending
       job retires the head jobs with INPUT_MISSING until the tags match.
     - ``dv/top/test_top_stream.py`` pairing (missing burst, pending-tag push refused)
   * - S4
     - The tail of a burst cut by reset carried a reused tag and was loaded
       into the new job from couple 0.
     - high
     - A start-of-burst bit in TUSER. Beats without it are discarded while no
       burst is in progress.
     - ``dv/top/test_top_control.py`` reset_mid_burst (stale tail and a reused tag)
   * - S5
     - A gateway reset in mid-traffic let read data that the interconnect
       still owed be taken as a descriptor.
     - high
     - CTRL.QUIESCE completes every outstanding AXI transaction before a
       reset, and the reset must also reset the attached AXI port.
     - ``dv/top/test_gw_control.py`` s5_quiesce_before_reset
   * - S6
     - An all-zero burst decoded to all zeros, passed a zero-start CRC and
       was reported as good data.
     - medium
     - The CRC register starts at all ones (window 0 in the stop test, the
       output stage, the transmitter).
     - ``dv/top/test_top_jobs.py`` crc_all_zero, the model's CRC tests
