LDPC decoder microarchitecture
==============================

The decoder is five units under one top (``gr_ldpc_dec``), and the core holds
four more. A job's context goes from the registers into the front end's
context queue. The front end checks it against its code slot, pairs it with
a frame on the input stream and loads the frame into one of two input slots,
one column word of Z values at a time. The core decodes two frames at once,
alternating layer by layer, and writes each frame's hard decisions into one
of three decision buffers. The output stage retires jobs in push order,
packs their bits into beats and posts their statuses.

::

  s_axis_llr -> gr_ldpc_front (queue, setup, pairing, gearbox, input slots 0/1)
                    |  job                ^ input slot reads
                    v                     |
                gr_ldpc_core:  gr_ldpc_sched -> APP / input slot, messages (gr_ldpc_mem)
                               -> gr_ldpc_qsn (rotate by s) -> gr_ldpc_cnu (Z lanes)
                               -> gr_ldpc_qsn (rotate back) -> APP, messages, decisions
                    |  done                  ^ decision reads
                    v                        |
                gr_ldpc_out (push order, packing, status) -> m_axis_dec
  gr_ldpc_regs (APB, context push, status FIFO, counters, irq)
  gr_ldpc_code (descriptors, entry RAM, rule checks, job counts)

The units share only the generic wrappers of the turbo decoder (``gr_fifo``,
``gr_ram_1p``, ``gr_ram_2p``, ``gr_rr_arb``, ``gr_rst_sync``). Types are in
``gr_ldpc_pkg`` and reach the units as type parameters, with the build
configuration ``CFG`` (``gr_ldpc_cfg_t``).

Unit interfaces
---------------

The top shows every connection. The handshakes between units are:

================================  =========================================================
interface                         rule
================================  =========================================================
context push (regs to front)      ``push_valid`` is an accepted push. The registers accept
                                  it only when ``push_ready`` is high and
                                  ``query_pending`` is low for the staged tag
                                  (``query_tag``), both as they stand at the start of the
                                  cycle.
code access (regs to code)        ``code_req_valid`` is high in the APB access phase of an
                                  aligned access to 0x100 .. 0x11C (writes with
                                  every strobe set). ``code_rsp`` answers in the same
                                  cycle (read data, PSLVERR).
job counts                        an accepted push increments the count of its slot. The
                                  output stage decrements it (``use_dec``) in the cycle the
                                  job's status enters the status FIFO.
record (front to out)             one record a job in push order, valid/ready. A decoded
                                  job's record goes in the same cycle as its job enters the
                                  core, and only then.
job (front to core)               valid/ready. The core takes a job when a frame slot and
                                  the next decision buffer are free.
input slot read (core to front)   address in cycle t, Z values in cycle t + 1, never stalls.
                                  The core reads a slot only between taking its job and
                                  releasing it (``in_release``).
entry read (core to code)         address {slot, entry} in cycle t, entry in cycle t + 1.
done (core to out)                a pulse per frame with its decision buffer, iterations,
                                  PARITY_OK, EARLY_STOP and abort flag. The output stage
                                  always takes it.
decision read (out to core)       address in cycle t, Z bits in cycle t + 1. The output
                                  stage frees the buffer (``hd_free``) when the job's status
                                  is posted.
================================  =========================================================

Decision buffers are given out and freed in round-robin order, 0, 1, 2, 0,
so the output stage knows the buffer of each decoded record from its own
count.

Layered pipeline
----------------

The scheduler issues at most one entry a cycle, and the datapath behind it
is a fixed pipeline with no stall:

==========  ====================================================================
cycle       step
==========  ====================================================================
t           issue: APP or input-slot address, message address
t + 1       read data, an input-slot value v becomes -v (10 bits), the message
            is zero in the first iteration
t + 1 .. 3  read rotation by s (``gr_ldpc_qsn``), messages delayed beside it
t + 3       ``rd_valid_i`` of the check-node lanes (``gr_ldpc_cnu``)
w           ``wr_valid_o``, message written, rotation back by (Z - s) mod Z
w + 2       APP write, decision write for an information column, scoreboard
            cleared, observation point
==========  ====================================================================

The message memory is not read in the first iteration, so its contents are
never assumed. The lanes compute Q, push it with the read signs and the
entry's tag into the Q FIFO and update the layer's running minimum. When a
layer's last entry has passed, the write phase takes its entries from the Q
FIFO in issue order, one a cycle.

A read of a column can issue from cycle w + 3, the cycle after the column's
APP write, never in the cycle of the write. With the write phase idle, the
k-th entry (from 0) of a layer of d entries whose first entry issued in
cycle t is written back in cycle t + d + k + 7, and its column can be read
again from t + d + k + 8. The other frame's layer hides most of that time.

The interface between the core's datapath and ``gr_ldpc_cnu`` is:

===================  ===  =============================================================
signal               dir  meaning
===================  ===  =============================================================
rd_valid_i           in   an entry's read values, in row order
rd_tag_i             in   its tag (``etag_t``)
rd_app_i[r]          in   a_k[r]
rd_msg_i[r]          in   R_old, zero in the first iteration
wr_valid_o           out  an entry's new values, in issue order
wr_tag_o             out  its tag
wr_app_o[r]          out  A_new in row order, before the rotation back
wr_msg_o[r]          out  R_new
wr_changed_o         out  a hard decision of a row r < Z changed
parity_valid_o       out  a layer's read phase has ended
parity_tag_o         out  tag of the layer's last entry
parity_fail_o        out  a row r < Z of the layer has odd parity
===================  ===  =============================================================

Lanes at and above Z carry values that nothing reads, and they never set a
flag. The write phase never stalls. The scheduler's credits (Scheduler)
keep the Q FIFO and the queue of finished layers from overflowing.

Scheduler
---------

Each frame slot (``gr_ldpc_frame``, one instance a slot) holds its job,
decision buffer, iteration, layer, position in the layer, a column
scoreboard, first-read bits, the count of its entries in flight and its
stop-test flag. It also keeps a queue of the next four entries of its code.
The entry RAM is read once a cycle for the slot whose queue is emptier, and
a tie goes to the frame that issued last. The frame in mid-layer is
therefore never starved, and the waiting frame has entries ready when its
turn comes. The queue runs ahead across iteration ends and is cleared when
the next job starts in the slot.

The head entry of a frame can issue when all of these hold:

- the frame is running, not waiting for its stop test,
- its column is not marked in the frame's own scoreboard,
- fewer than ``CFG.qfifo_depth`` entries are between issue and
  ``wr_valid_o``,
- for the last entry of a layer, fewer than ``CFG.layer_states`` layers are
  between the issue of their last entry and the ``wr_valid_o`` of their last
  entry, which covers the time the lanes hold a layer's state,
- for the first entry of a layer, no abort is pending.

A started layer is issued to its end. Between layers the frame that did not
issue the last layer goes first when its head can issue, and otherwise the
same frame goes on, so a layer switch costs no cycle.

Issue marks the entry's column and counts the entry in flight. The APP
write-back clears the mark, sets the column's first-read bit and lowers the
count. An entry whose first-read bit is clear reads the input slot. Within
a frame a marked column has exactly one entry in flight, and the number of
marked columns always equals the count in flight.

The tag's ``counts`` bit is set in every iteration when early stop is set,
and only in the last iteration otherwise. A layer's parity failure and an
entry's changed decision set the frame's flag when ``counts`` is set. At the
end of an iteration that counts, the frame waits until its count in flight
is zero. It then finishes if early stop is set and the flag is clear, or if
the limit is reached, and otherwise clears the flag and begins the next
iteration. An iteration that does not count runs into the next one without
a wait. The done word gives the iterations run, PARITY_OK when the flag is
clear, and EARLY_STOP when early stop is set, the flag is clear and the
limit was not reached.

The input slot is released as soon as every column below nb has its
first-read bit set, which is at the end of the first iteration. A frame
that finishes still holding its input slot releases it first. The done
pulse follows, and the frame slot is free from the cycle of the pulse.
Releases and done pulses are registered and go out one a cycle, frame slot
0 first. A job is taken when a frame slot is free, the next decision buffer
in round-robin order is free and no abort is pending. Slot 0 is used first.

From the cycle of ``abort_i`` on, no layer starts. A frame with an open
layer issues it to its end. Each frame then finishes as aborted, with 0
iterations, once it has no open layer and nothing in flight. A frame whose
final decision was taken in the cycle of ``abort_i`` or earlier keeps its
result. No job is taken until both frame slots are free again. The decision
buffer of an aborted frame stays in use until the output stage frees it,
which keeps the round-robin order.

Memories
--------

``gr_ldpc_mem`` holds the core's memories on ``gr_ram_2p``. The APP and
message memories hold both frame slots, with the slot as the top address
bit. The three decision buffers share one RAM addressed by {buffer, column}.
At 96 lanes:

=====================  ======================  ==========================================
memory                 words x bits            use
=====================  ======================  ==========================================
APP                    64 x 960                2 frame slots x 32 columns, 1 read + 1 write
messages               256 x 672               2 frame slots x 128 entries, 1 read + 1 write
input slots            2 x (32 x 768)          own macros each, loading never meets reads
entries                1,024 x 13              8 slots x 128, APB appends, scheduler reads
decision buffers       96 x 96                 3 buffers x 32 columns, core writes,
                                               output stage reads
=====================  ======================  ==========================================

No memory port sees a read and a write of one word in the same cycle. The
scoreboard keeps an APP read away from the write of its column, a message
is read in the iteration after its write, and the output stage reads only
the buffers of finished frames.

Rotation network
----------------

Each ``gr_ldpc_qsn`` is built from two logarithmic shifters over all lanes.
One moves lane r + s down to lane r, the other moves lane r - (Z - s) up to
lane r. Lanes below Z - s take the first, lanes from Z - s up to Z take the
second, and lanes from Z up are zero, so the rotation needs no multiplier or
modulo for any Z. The first stage applies the lower half of the shift bits,
and the second applies the upper half and the merge into the output
register, which gives the ``QsnStages`` latency of 2 cycles. The valid bit
and the side word are delayed alike. The write-back instance is given the
shift (Z - s) mod Z.

Check-node lanes
----------------

In the cycle an entry arrives, every lane of ``gr_ldpc_cnu`` forms Q and its
magnitude, updates the layer's min1, min2, idx and sign product, and adds
the sign of the value read into the row parity. Q, the read signs and the
tag are pushed into the Q FIFO (``gr_fifo``, ``CFG.qfifo_depth`` entries, a
two-port RAM at the full build). One cycle after the layer's last entry the
parity flag is output, and the running state goes into the queue of finished
layers (``CFG.layer_states`` entries, in flops) with the scale and offset
already applied to min1 and min2, which keeps the multiply out of the write
phase. The write phase runs whenever that queue holds a layer. It pops one Q
FIFO entry a cycle, forms R_new and A_new and registers them with the
changed flag, and the entry that closes the layer releases its state. With
the write phase idle, a layer's first ``wr_valid_o`` comes 3 cycles after
the ``rd_valid_i`` of its last entry. The state is queued one cycle after
the last update on purpose, because an entry that goes through the FIFO's
RAM takes three cycles to reach its head, and a layer of two entries behind
a backlog would otherwise find the FIFO empty.

Front end
---------

``gr_ldpc_front`` takes contexts from the registers, checks them, pairs
them with frames, loads the frames into the input slots and hands jobs to
the core and records to the output stage in push order. The column gearbox
is its own module (``gr_ldpc_gearbox``).

The context queue is a ``gr_fifo`` of ``CFG.ctx_depth`` entries. Its head
is popped into a head register, and setup checks the job there against its
code slot in the pop cycle. A job that passes waits in the head register
for its frame. We count it in the queue level, so ``CFG.ctx_depth`` pending
contexts fill the queue and the next push is refused. A rejected job leaves
at once as a CONFIG_ERROR record. The pending tags are kept in a 256-bit
map, set by a push and cleared when the job's frame starts, or when it is
rejected or retired. ``query_pending`` reads the map as it stands at the
start of the cycle.

The stream side has three states:

=========  =================================================================
state      behaviour
=========  =================================================================
idle       waits for a start of frame, with TREADY high only while the
           head job is legal, an input slot is free, the order list has
           room and the gearbox is idle
load       passes beats to the gearbox and counts values down from
           F = (nb - p) Z
drain      drops beats up to TLAST or up to the next start of frame
=========  =================================================================

A start-of-frame beat that must wait, because it retired the head job with
INPUT_MISSING or cut the loading frame short, is kept in the held-beat
register and compared again once the next head job is ready. The beat that
holds value F - 1 ends the frame, and without TLAST the stream goes to drain
with INPUT_LONG.

The gearbox holds one beat and moves its values into a column register, up
to the end of the beat or of the column, whichever comes first. A completed
column is written to the slot memory in the next cycle, while the next
column fills, so a beat that completes several columns (Z < 8) stalls the
stream for one cycle per column. The p punctured columns are written as
zeros first. After the end of a short frame the partial column and every
remaining column are written with zeros past the received values. Loading a
frame takes about ceil(F / 8) + nb cycles, and the job counts as loaded in
the cycle after its last column write.

Each input slot is a ``gr_ram_2p`` of ``CFG.columns`` words of
``CFG.lanes`` x 8 bits, so loading one slot never meets the core's reads of
the other. A slot moves through four states:

=========  ==========================================  =====================
state      meaning                                     left by
=========  ==========================================  =====================
free       no job                                      a frame start
loading    the gearbox writes it                       the last column write
loaded     the job waits for the core                  the hand-off
core       the core reads it                           ``in_release``
=========  ==========================================  =====================

Every job leaves the head register through an 8-entry order list, either as
a finished record (CONFIG_ERROR, INPUT_MISSING, ABORTED) or as a reference
to its input slot. The list's head is passed on only when it is finished,
or when its slot is loaded and both the core and the output stage take it.
``job_valid`` waits for ``rec_ready`` and ``rec_valid`` waits for
``job_ready``, so the two handshakes complete in one cycle.

An abort marks every queued context, the head job and every slot that is
loading or loaded, and all of them leave the order list as ABORTED records
in push order, with INPUT_SHORT and INPUT_LONG cleared. The gearbox is
cleared, and a frame that was loading drains without being counted. No job
is handed to the core in the abort cycle. A push in the abort cycle is kept,
because the queue marks only the entries it held at the start of that cycle.

Output stage
------------

``gr_ldpc_out`` keeps the records in a 4-entry FIFO and retires them from
its head. Decoded records take the decision buffers 0, 1, 2, 0 in order,
which a pointer of its own follows. A done pulse is stored against its
buffer until that buffer's record reaches the head, so frames may finish in
any order.

A record with no output posts its status as soon as it is at the head. A
decoded record waits for its buffer's result. If the frame was aborted it
posts ABORTED alone, with 0 iterations, and sends no beat. Otherwise the
stage reads columns 0 to kb - 1, masks every bit from Z up and appends them
to a bit accumulator of 3 x 64 + ``CFG.lanes`` bits (288 at 96 lanes). A
read is issued only when the accumulator could take its answer even if no
beat left in that cycle, so TREADY never reaches the read enable. A beat
leaves the accumulator whenever it holds 64 bits, or the last bits of the
job. Bits above the fill level are always zero, which gives the zero pad of
the last beat. At Z = 96 the reads stay ahead of the stream, so without
back-pressure a job sends one beat a cycle.

The status is posted in the cycle after the last beat is taken, and it waits
there while ``status_ready`` is low. In the cycle it is posted the stage
pulses ``use_dec`` with the job's code slot and, for a decoded job,
``hd_free`` with its buffer. ``busy_o`` is high while beats or a status are
waiting to leave.
