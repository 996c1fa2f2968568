Microarchitecture
=================

Both tops hold one ``gr_ctc_engine``, which contains the reset synchronizer,
the register file, the context queue, job setup, the loader, the input
memory, the decoder core ``gr_ctc_core`` and the output stage. The payload
top adds the AXI4-Stream ports and the encoder, and the gateway top adds the
DMA. A job moves through three stages in push order and each stage
holds its own registered copy of the job record (``gr_ctc_pkg::job_t``),
latched at handoff. Every handoff is a valid/ready pair carrying a record.
Jobs that are rejected, retired or dropped travel through every stage as
empty records (``empty`` set), so statuses leave in push order.

.. code-block:: text

   APB -> gr_apb_regs -> gr_ctx_queue -> gr_job_setup -> gr_depuncture
                                                            |  (writes)
   s_axis ----------------------------------------------> gr_input_mem
                                                            |  (reads)
                                 gr_ctc_core: gr_iter_ctrl, W x (gr_ilv_agen,
                                 gr_siso_window), gr_ext_mem, gr_crc_combine
                                                            |
                  m_axis_dec <- gr_out_stage <- decision memory
                  m_axis_enc <- gr_encoder  <-'
                  status FIFO -> gr_apb_regs

Units
-----

==================  ========================================================
module              role
==================  ========================================================
gr_ctc_engine       the units shared by both builds and their wiring, jobs
                    from CTX_PUSH or from the DMA by ``CFG.has_dma``
gr_rst_sync         reset synchronizer, with PREADY from a flop of its own
                    so the reset tree does not reach the APB port
gr_apb_regs         APB4 slave, context registers and push, status pop,
                    interrupt, counters
gr_ctx_queue        64-entry context queue in a RAM wrapper, pending-tag
                    bitmap (256 bits), abort marking
gr_job_setup        job record and the setup sequence, window length and
                    count, soft value count, within 64 cycles
gr_setup_legality   field limits, permutation rule, N against the code
                    period, P0 coprime with N, L against the bank depth
gr_setup_ilv        interleaver constants and window starts in (bank,
                    offset) form
gr_setup_crc        CRC fold factors x\ :sup:`2L` and x\ :sup:`2 L_last`
                    mod G
gr_depuncture       pairing rules, framing, depuncturing at two couples a
                    cycle, input buffer ownership
gr_input_mem        2 buffers x W banks, two couples (96 bits) a word, 1P
gr_ilv_agen         one (bank, offset) a cycle in the window's read order
gr_siso_window      one SISO window (sub-window sequencer, BMU, backward
                    ACS, difference-metric memory, forward ACS, traceback,
                    LLR, sub-window buffer, boundary store)
gr_ext_mem          W banks of exchange words (1R1W), crossbars, per-window
                    in-order queues, per-bank round-robin, decision memory
gr_iter_ctrl        halves, barrier, boundary exchange, stop test, buffers
gr_crc_combine      folds the per-window CRC remainders
gr_out_stage        decision read in natural order, block CRC, decoded
                    stream, status
gr_encoder          re-encoding (payload build)
==================  ========================================================

Buffers
-------

The input memory and the decision memory are ping-pong. The loader writes
input buffer ``job.in_buf`` and the core releases it when the job's decoding
ends (``in_release``). The core writes decision buffer ``dec_buf`` and the
output stage releases it when it has read it (``dec_release``). A stage
waits while the buffer it needs is held. Empty records use no buffer.

Decoding one job
----------------

The iteration controller starts every window of the job with a
``win_cmd_t`` and a one-cycle ``start``. A window raises ``done`` when its
last exchange write has been accepted by the extrinsic memory, and the
controller waits until every window is done and the extrinsic memory reports
that no write is queued (the barrier). At the barrier it pulses ``bnd_load``
so that every window takes alpha from its left neighbour and beta from its
right neighbour (with the circular wrap over W\ :sub:`eff` windows) for the
constituent decoder of the half that just ended.

After a natural half from h = 2 on, a job with early stop runs the stop test
at the barrier. Without a CRC the test reads only the mismatch flags of the
windows, which are ready at the barrier, and the next half starts without
delay. With a CRC the controller pulses ``crc_start`` and holds the next
half until ``gr_crc_combine`` returns the block remainder. The fold takes
one window a cycle, and the next half starts W\ :sub:`eff` cycles later than
it would without the test. A passing test ends the job after the same
W\ :sub:`eff` cycles.

We hold the whole half rather than start it at once and delay only its
decision writes. The hold keeps the decisions that the test checks in place
until its result is known, and its cost is small against every target. A job
whose test never passes runs I - 1 tests and loses (I - 1) W\ :sub:`eff`
cycles:

=====================================  ==============  =========  ====================
job                                    W\ :sub:`eff`   hold       target
=====================================  ==============  =========  ====================
N = 48, I = 8, W\ :sub:`job` = 8       6               42 cycles  latency at most
                                                                  1,000 cycles
N = 2,048, I = 6, W\ :sub:`job` = 8    8               40 cycles  50 Mbit/s, a job
                                                                  every 5,242 cycles
N = 2,048, I = 6, W\ :sub:`job` = 16   16              80 cycles  100 Mbit/s, a job
                                                                  every 2,621 cycles
=====================================  ==============  =========  ====================

The latency test at N = 48 runs with the CRC-16 stop test on and never
passes it, so its figure includes the 42 cycles.

SISO window ports
-----------------

The window is built from five units, each small enough to be laid out
alone: ``gr_siso_ctrl`` (sub-window sequencer, sub-window buffer, both
branch metric stages, difference-metric memory and write queue),
``gr_bwd_proc``, ``gr_fwd_proc`` with the traceback pair, ``gr_llr`` and
``gr_bnd_store``. The window level itself holds only their connections and
the traceback invariant assertion.

``gr_siso_window`` has parameters ``CFG`` and the struct type parameters of
its interfaces, and these ports:

==================  =====  ==============  ==============================================
port                dir    type            meaning
==================  =====  ==============  ==============================================
start_i             in     logic           begin a half with cmd_i (one cycle)
cmd_i               in     win_cmd_t       held for the half
abort_i             in     logic           stop at once and go idle
done_o              out    logic           half finished, every write accepted; held
                                           until the next start
rsp_o               out    win_rsp_t       mismatch flag and CRC, valid with done_o
alpha_end_o         out    bnd_vec_t       alpha after the window's last couple
beta_start_o        out    bnd_vec_t       beta at the window's first couple
bnd_load_i          in     logic           take alpha_in_i and beta_in_i (one cycle)
bnd_dec_i           in     logic           constituent decoder of those values
alpha_in_i          in     bnd_vec_t       from the left neighbour
beta_in_i           in     bnd_vec_t       from the right neighbour
addr_valid_i        in     logic           interleaver address available
addr_ready_o        out    logic           address taken
addr_i              in     bo_addr_t       exchange address in read order
in_rd_valid_o       out    logic           input memory read, own bank
in_rd_req_o         out    in_rd_req_t
in_rd_rsp_i         in     in_rd_rsp_t     InMemRdLatency cycles later
ext_rd_valid_o      out    logic           exchange read request
ext_rd_ready_i      in     logic
ext_rd_req_o        out    ext_rd_req_t
ext_rd_rsp_valid_i  in     logic           read data, in request order
ext_rd_rsp_i        in     ext_rd_rsp_t
ext_wr_valid_o      out    logic           exchange write
ext_wr_ready_i      in     logic
ext_wr_req_o        out    ext_wr_req_t
==================  =====  ==============  ==============================================

A window takes exactly L\ :sub:`w` addresses a half. An address offered
after the last one waits, untaken, until the next start. The window keeps at
most ``ExtRdCredits`` reads outstanding and accepts
read data in any cycle (it never backpressures a response). The address
stream gives, in the natural half, (w, offset) and, in the interleaved half,
pi(j) in (bank, offset) form, in the order of the backward pass: sub-windows
in increasing order, each from its last couple down. The window stores the
address of each couple in its sub-window buffer and writes the couple's word
back to the same address later. The swap flag is j's parity, which the
window derives from its own position count (window starts are multiples of
4).

A first-iteration command (``cmd_i.first_iter``) makes the window use zero
for every starting vector. The window saves the beta of every sub-window
start for the next half of the same constituent decoder.

Recursion timing
----------------

The recursion units are laid out and timed one by one with the flow's SDC,
which gives 30 % of the cycle to the neighbour on each side of a port. We
keep the recursion loops, and every path that leaves them, away from the
ports:

- The backward and forward processors copy ``log_map`` into a local
  register. The algorithm is held for the whole half, so the copy takes the
  port delay and the fanout to every correction table out of the loops.
- The backward processor drives its traceback-check outputs (``step_*``)
  from registers, one cycle after the difference metrics of the same couple.
- The forward processor reads the difference-metric memory when a couple
  enters and registers the couple. A cycle later it registers the six
  differences read with their corrections lut(\|d\|), and the forward ACS
  and the traceback pair work on them in the cycle after. A couple leaves
  for the LLR unit two cycles after it enters (``valid_i`` to ``valid_o``).
- The traceback unit adds up each rebuilt metric in carry-save form, so the
  path from the registered differences passes a single carry chain.

Window memories
---------------

The sub-window buffer and the difference-metric memory hold one RAM per
half. Sub-window s reuses the half of s - 2 and pops into it only after the
forward pass has issued every couple of s - 2. A half is therefore never read
and written in the same cycle, and each half is a single-port RAM. The
difference-metric memory is written and read two cycles after the buffer, and
the same holds for it.

The boundary store is one single-port RAM with an entry per decoder and
sub-window. It keeps states 1 to 7 of each normalized vector, because state 0
is zero after normalization. A starting-vector read takes the port first,
and a save that meets it is written one cycle later. Reads and saves each
come once a sub-window, so a save never waits twice. The last alpha of a half
comes after the last save, and the two share one normalizer.

The RAM wrappers build an array from SRAM macros when it holds more than
4,096 bits, and also when the smallest macro tiling takes less area than
flops at 100 um\ :sup:`2` a bit. In the payload build this puts the three
window memories and the decision memory into macros.

Core ports
----------

``gr_ctc_core`` has parameter ``CFG`` and these ports:

=================  ===  ===============  =========================================
port               dir  type             meaning
=================  ===  ===============  =========================================
abort_i            in   logic            drop the job in decode
job_valid_i        in   logic            a loaded (or empty) job
job_ready_o        out  logic
job_i              in   job_t
in_rd_valid_o      out  [W] logic        input memory reads, buffer in_rd_buf_o
in_rd_req_o        out  [W] in_rd_req_t
in_rd_buf_o        out  logic
in_rd_rsp_i        in   [W] in_rd_rsp_t
in_release_o       out  logic            input buffer in_release_buf_o is free
in_release_buf_o   out  logic
out_valid_o        out  logic            decoded (or empty) job
out_ready_i        in   logic
out_o              out  out_job_t
dec_rd_valid_i     in   logic            decision read by the output stage
dec_rd_req_i       in   dec_rd_req_t
dec_rd_rsp_o       out  dec_rd_rsp_t     DecRdLatency cycles later
dec_release_i      in   logic            decision buffer dec_release_buf_i is free
dec_release_buf_i  in   logic
busy_o             out  logic            a job is decoding
=================  ===  ===============  =========================================

Gateway DMA
-----------

In the gateway build ``gr_dma`` replaces the stream ports. It fetches job
descriptors from the ring and pushes their contexts into the context queue,
reads each job's soft values when the loader asks for them, and writes the
decoded bits and the status words. All of it shares one AXI4 master through
a read port and a write port.

.. code-block:: text

   ring  -> gr_dma_desc -> gr_ctx_queue -> gr_job_setup -> gr_depuncture
   input -> gr_dma_rd  ------------------------------------^   | load request
   gr_out_stage -> gr_dma_wr     -> output bits                 |
                -> gr_dma_status -> status word, status FIFO    |
   gr_dma_desc, gr_dma_rd     -> gr_dma_rd_port (AR, R)         |
   gr_dma_wr, gr_dma_status   -> gr_dma_wr_port (AW, W, B)      |
   slot table (8 entries) <- gr_dma_desc, read by gr_dma_rd, gr_dma_wr, gr_dma_status

==================  ========================================================
module              role
==================  ========================================================
gr_dma              QUIESCE latch, idle, instances below
gr_dma_slots        slot table in flops, one write and three read ports
gr_dma_desc         descriptor fetch, slot allocation, job push, RING_TAIL,
                    DESC_ERROR
gr_dma_rd           input reads and the soft stream to the loader
gr_dma_rd_port      AR arbitration, RVALID steering by ID, read burst count
gr_dma_wr           decoded stream to 128-bit write bursts, one completion
                    per job
gr_dma_status       status word write, status FIFO post, slot release
gr_dma_wr_port      AW arbitration, W steering, B routing, write counts
==================  ========================================================

Slots, tags and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job holds one of ``DmaSlots`` (8) slots from its descriptor read to its
status write. Slots are allocated in turn by a 3-bit pointer and freed in
the same order by ``gr_dma_status``, so a count of taken slots is all the
allocator needs. The slot number is the job's tag. A slot returns only after
its status is written, long after the load released the tag, so a DMA push
never meets a pending tag. The sequence number is a counter that steps at
each push.

The slot table keeps what the job needs after its context has gone to the
queue (``dma_slot_t``: input address and length, output address, status
address, POST). It is written once per job, at the push, and has three
combinational read ports, one each for the input reader (by the load request
tag), the output writer (by the stream tag) and the status writer (by the
status tag).

The allocation pointer, the count and the table are not touched by an abort.
Dropped jobs still write their ABORTED status and free their slots in order.

Descriptor fetch
~~~~~~~~~~~~~~~~

``gr_dma_desc`` starts a fetch when RING_ENABLE is set, RING_SIZE is not
zero, QUIESCE is clear, RING_TAIL differs from RING_HEAD and fewer than 8
slots are taken. RING_SIZE is zero only from reset until its first accepted
write, and its index mask would then be all ones. It reads
the entry as one 4-beat burst with ARID 0 and stages the fields beat by
beat. When the fourth beat has returned with every beat OKAY, the job is
offered to the context queue with the next slot as tag and re-encoding off,
and on the handshake the slot table entry is written and RING_TAIL advances.
Any error response discards the staged fields and pulses ``desc_error`` with
the entry index, and ``gr_apb_regs`` then clears RING_ENABLE. The next fetch
may start in the cycle after the push, so with 8 slots the descriptors of
later jobs are fetched long before the loader needs them.

Some cases need a rule of their own:

- The context queue refuses a push in an abort cycle, so the push waits one
  cycle and the job is not dropped by that abort.
- An accepted RING_SIZE write pulses ``ring_reset``, which zeroes RING_TAIL
  and drops a fetch in progress. Its read still completes on the bus, but
  no job is pushed and no DESC_ERROR is reported, because the entry belongs
  to the old ring.
- The context queue holds 64 contexts and the DMA at most 8 jobs, so the
  push never waits for room.

Input reads
~~~~~~~~~~~

The loader raises ``load_req_valid`` with the tag and K of its head job
while that job is armed (pairing rule 1). ``gr_dma_rd`` keeps a started bit
per slot, so a request that stays high until the first beat arrives starts
the job's read once. The bit is cleared when the slot is allocated again.
The reader holds one job at a time. The loader raises its next request only
after it has taken the last value of the current job, and by then the reader
has sent that job's final beat, so a second job register would never fill
(assertion ``a_one_load_request``).
The reader reads min(length, K) bytes in bursts of up to 16 beats that stop
at every 4 KB boundary.

Read data goes into a 32-beat buffer (``gr_fifo`` in flops). A burst is
offered only when the buffer has room for all of its beats next to the ones
already promised to earlier bursts, so RREADY never drops, and at most
``DmaRdBursts`` (4) bursts are outstanding. At a read latency of 32 cycles
two 16-beat bursts in flight keep the buffer ahead of the loader, which
takes one 8-value beat a cycle. The reader turns each 16-byte beat into two
stream beats and marks the first one of the job with start of burst.

The framing rules of the soft input stream cover most lengths. Two cases
need a sideband to the loader:

================  ===========================================================
signal            meaning
================  ===========================================================
s_axis_terror_i   the beat stands for an input beat that returned an error.
                  It is zero, carries TLAST, and ends the job with
                  READ_ERROR (INPUT_SHORT and INPUT_LONG clear), which
                  leaves the loader empty and frees its input buffer.
s_axis_tshort_i   set on the TLAST beat of a length under K. The loader
                  reports INPUT_SHORT even when the zero lanes of that beat
                  reach value K-1.
================  ===========================================================

The sequences the loader sees are:

- Length at least K: the beat that holds value K-1 has its later lanes zero.
  With a length over K it has no TLAST, and one zero beat with TLAST follows,
  so the loader reports INPUT_LONG and drains. The excess is never read.
- Length under K: the last beat has TLAST and ``s_axis_tshort_i`` set.
- Zero length: one zero beat with start of burst, TLAST and
  ``s_axis_tshort_i``, and no read.
- Read error: the failed beat goes out as above, no further burst is offered
  for the job, and the rest of its bursts in flight are counted off by their
  last beats and dropped.

On an abort the reader offers no further burst, drops the beats of the
bursts in flight the same way, removes the buffered beats and forgets the
job. A beat already offered to the loader stays until it is taken, and the
loader discards it as the tail of a dropped burst. The next job's read can
start at once, since its beats come back after the dropped ones.

Output and status writes
~~~~~~~~~~~~~~~~~~~~~~~~

``gr_dma_wr`` pairs two stream beats into one 16-byte beat (WSTRB from
TKEEP) and cuts the job's beats into bursts at 16 beats and at 4 KB
boundaries, starting from the output address of the slot named by TUSER. It
buffers two whole bursts and offers a burst's address only when all of its
beats are buffered. When every burst of a job has its response, it signals
one completion with the OR of their errors.

``gr_dma_status`` takes the statuses in order. The status of a decoded job
(halves not zero) waits for that job's completion and gets WRITE_ERROR from
it. The status beat is written with AWID 1, and after its response the word
is posted in the status FIFO when the slot's POST bit is set, with
WRITE_ERROR also set by a failed status write. The slot is freed last.

``gr_dma_wr_port`` grants the two requesters an address each in turn and
keeps the granted IDs in a FIFO that steers W in address order. It routes B
by BID and counts addresses without a response and W beats still owed.

AXI ports, QUIESCE and idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ports drive the constant AXI attributes of the interface
specification. RREADY and BREADY rise one cycle after the block leaves
reset and then stay high.
The read port gives the descriptor reader priority, since it has at most one
read in flight. An address shown on the bus keeps its grant until the
handshake. The port steers only RVALID by RID, and the beat goes from the
bus to both requesters in ``gr_dma``, so the 128 data bits do not pass
through the port when it is laid out alone.

QUIESCE is a latch in ``gr_dma`` that the one-cycle pulse from
``gr_apb_regs`` sets and only reset clears. The pulse acts in its own cycle
(the cycle after the CTRL write), and from then on no new address is shown
on AR or AW. An address already shown stays until its handshake, its W beats
are sent and its responses taken. A request that was waiting inside the DMA
is never shown. STATE.DMA_IDLE is the AND of the two ports' idle outputs: no
address shown, no R beat or B response expected and no W beat owed.
