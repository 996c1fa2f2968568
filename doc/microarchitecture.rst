Microarchitecture
=================

Both tops wrap one decoder core, ``gr_ctc_core``, with their own front and
back ends. A job moves through three stages in push order and each stage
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
