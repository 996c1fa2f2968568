LDPC decoder interface
======================

This note specifies everything that is seen at the ports and registers of
the QC-LDPC decoder (``gr_ldpc_dec``). The arithmetic of decoding is in the
algorithm specification. The block runs on one clock (``clk_i``, 64 MHz) and
one active-low asynchronous reset (``rst_ni``). Software drives it the same
way as the turbo decoder's payload build: it loads codes into the code table,
pushes a job context per codeword, sends the frame's soft values on the
input stream, and reads one status word per job.

Jobs
----

Each pushed job passes setup, load, decode and output in push order, except
that frames may finish decoding out of order. The output stage restores
push order. Every pushed job posts exactly one status word, in push order,
whatever happens to it.

Every context carries an 8-bit tag. The tags of all pending contexts must
differ. A context is pending from its push until the first beat of its frame
is taken, or until it is rejected or dropped. A frame finishes decoding in
the cycle its last write-back lands.

Ports
-----

=======================  ===  =====  ==========================================
port                     dir  width  meaning
=======================  ===  =====  ==========================================
clk_i                    in   1      clock
rst_ni                   in   1      asynchronous reset, active low
psel_i                   in   1      APB4 select
penable_i                in   1      APB4 enable
pwrite_i                 in   1      APB4 write
paddr_i                  in   12     APB4 byte address
pwdata_i                 in   32     APB4 write data
pstrb_i                  in   4      APB4 write strobes
pprot_i                  in   3      APB4 protection, ignored
prdata_o                 out  32     APB4 read data
pready_o                 out  1      APB4 ready
pslverr_o                out  1      APB4 error
s_axis_llr_tvalid_i      in   1      soft input stream
s_axis_llr_tready_o      out  1
s_axis_llr_tdata_i       in   64     eight soft values, value i in bits 8i+7:8i
s_axis_llr_tuser_i       in   9      bits 7:0 tag, bit 8 start of frame
s_axis_llr_tlast_i       in   1      last beat of a frame
m_axis_dec_tvalid_o      out  1      decoded information bits
m_axis_dec_tready_i      in   1
m_axis_dec_tdata_o       out  64     decoded bits, first bit in bit 0
m_axis_dec_tkeep_o       out  8      valid bytes
m_axis_dec_tuser_o       out  8      job tag
m_axis_dec_tlast_o       out  1      last beat of a job
irq_o                    out  1      interrupt, level, active high
=======================  ===  =====  ==========================================

The build parameter ``CFG.lanes`` (default 96) is the largest Z.

Register map
------------

All registers are 32 bits wide at the byte offsets below. Every access
completes without wait states. An access to an unmapped offset, a write with
PSTRB other than 1111, or a refused operation completes with PSLVERR, and a
read that fails returns zero. An access that fails has no other effect,
except that a refused push is counted and flagged (Context push). Writes to
read-only registers are ignored without error. Reserved bits read as zero.

======  ==============  ======  ===============================================
offset  name            access  content
======  ==============  ======  ===============================================
0x000   ID              RO      0x474C0100: 31:16 0x474C ("GL"), 15:8 major
                                version 1, 7:0 minor version 0
0x004   BUILD           RO      6:0 lanes, 15:8 context queue depth, 23:16
                                status FIFO depth, 31:24 code slots
0x008   CTRL            WO      0 ABORT
0x00C   STATE           RO      4:0 context queue level, 12:8 status FIFO
                                level, 16 loading, 17 decoding, 18 output busy
0x010   IRQ_STATUS      RW1C    0 STATUS_READY (status FIFO not empty, not
                                clearable), 1 PUSH_REFUSED, 2 FRAME_DISCARDED,
                                3 CODE_INVALID
0x014   IRQ_ENABLE      RW      same bits
0x020   CTX_JOB         RW      2:0 code slot, 13:8 iteration limit, 16 early
                                stop, 31:24 tag
0x024   CTX_MINSUM      RW      4:0 scale in sixteenths, 11:8 offset
0x038   CTX_PUSH        WO      any write pushes the context registers
0x040   STAT_POP        RO      a read pops the oldest status word
0x050   CNT_JOBS        RW      statuses posted, a write clears it
0x054   CNT_REFUSED     RW      pushes refused, a write clears it
0x058   CNT_DISCARDED   RW      input frames discarded, a write clears it
0x05C   CNT_EARLY       RW      jobs stopped early, a write clears it
0x100   CODE_SEL        RW      2:0 selected code slot
0x104   CODE_DESC       RW      descriptor of the selected slot: 6:0 Z,
                                13:8 nb, 20:16 mb, 25:24 p
0x108   CODE_ENTRY      WO      appends an entry to the selected slot: 4:0
                                column, 14:8 shift, 16 last (closes its layer)
0x10C   CODE_COMMIT     WO      any write commits the selected slot
0x110   CODE_STATE      RO      selected slot: 1:0 state (0 EMPTY, 1 VALID,
                                2 INVALID), 7:4 rule, 15:8 entries stored,
                                21:16 jobs using the slot
0x114   CODE_SLOTS      RO      state of slot i in bits 2i+1:2i
======  ==============  ======  ===============================================

Counters saturate at all ones. CNT_JOBS and CNT_EARLY count statuses as they
are posted in the status FIFO (CNT_EARLY those with EARLY_STOP). IRQ_STATUS
bits 1 to 3 are sticky and clear when written with one. ``irq_o`` is the OR
of IRQ_STATUS and IRQ_ENABLE bitwise. Reads of CTRL, CTX_PUSH, CODE_ENTRY
and CODE_COMMIT return zero without an error.

Code table
----------

The code table has eight slots. Each slot holds a descriptor (Z, nb, mb, p)
and up to 128 entries, and is EMPTY, VALID or INVALID. After reset every
slot is EMPTY with an all-zero descriptor and no entries.

Software selects a slot in CODE_SEL, writes its descriptor to CODE_DESC,
appends its entries in layer order to CODE_ENTRY and writes CODE_COMMIT.
A descriptor write restarts the slot's entry list, layer count, column-use
map and rule. Every accepted write to CODE_DESC, CODE_ENTRY or CODE_COMMIT
makes the slot EMPTY, and a commit then makes it VALID or INVALID.

The rules are checked as the writes arrive, against the descriptor in
force, and the slot keeps the number of the first rule broken since its
descriptor write. The entry RAM is never read to check a code.

====  ==============  ===================================================
rule  name            broken when
====  ==============  ===================================================
1     DESCRIPTOR      the descriptor has Z outside 1 .. lanes, nb outside
                      2 .. 32, mb outside 1 .. 16 or not below nb, p above
                      3 or not below kb = nb - mb, or the slot has had no
                      descriptor write since reset
2     COLUMN          an entry's column is not below nb
3     SHIFT           an entry's shift is not below Z
4     DEGREE_HIGH     an entry is the 25th of its layer
5     REPEAT          an entry's column is already in its layer
6     ENTRIES         an entry is the 129th of the code
7     DEGREE_LOW      an entry with ``last`` closes a layer of fewer than 2
                      entries
8     OPEN            at commit, the code has no entry or its last entry
                      does not close its layer
9     LAYERS          at commit, the number of closed layers is not mb
10    UNUSED          at commit, a column below nb is in no layer
====  ==============  ===================================================

An entry that breaks several rules records the lowest number. A slot that
has had no descriptor write since reset records rule 1 at its first append
or commit. The commit rules are checked in the order 8, 9, 10, only when no
earlier rule was recorded. CODE_STATE.rule reads the rule recorded so far
(0 for none), and a commit makes the slot VALID when it is 0 and INVALID
otherwise, setting IRQ_STATUS.CODE_INVALID. An entry that breaks a rule is
still stored and counted. Entries past the 128th are not stored, and
CODE_STATE.entries counts the stored ones.

Each slot counts the jobs that name it, from their accepted push to the
posting of their status (CODE_STATE bits 21:16). A write to CODE_DESC,
CODE_ENTRY or CODE_COMMIT while the selected slot's count is not zero is
refused with PSLVERR and changes nothing, so a code never changes under a
queued or running job. CODE_SEL can always be written.

Context push
------------

A write to CTX_PUSH copies CTX_JOB and CTX_MINSUM into the context queue (16
entries) and gives the job the next sequence number (8 bits, from 0 after
reset). The push is refused with PSLVERR, counted in CNT_REFUSED and flagged
in PUSH_REFUSED when the queue is full or the tag is already pending. A
refused push takes no sequence number.

A job is checked when it reaches setup, and is rejected with CONFIG_ERROR
when its slot is not VALID, its iteration limit is 0 or above 32, or its
scale is 0 or above 16. A rejected job never touches the stream and posts
its status in its turn.

Status
------

A read of STAT_POP returns and removes the oldest status word. When the
status FIFO (16 entries) is empty the read returns zero with PSLVERR and
removes nothing.

=======  ===============  ===================================================
bits     field            meaning
=======  ===============  ===================================================
7:0      tag              the job's tag
15:8     seq              the job's sequence number
21:16    iterations       iterations run (0 for a job not decoded)
22       PARITY_OK        the last iteration run satisfied every check and
                          changed no hard decision
23       EARLY_STOP       the stop test ended decoding before the limit
                          (clear when it passes in the last iteration
                          allowed)
24       CONFIG_ERROR     the job was rejected at setup
25       INPUT_SHORT      the frame ended early and was zero-filled
26       INPUT_LONG       the frame ran long and the excess was discarded
27       ABORTED          the job was dropped by an abort
28       INPUT_MISSING    a later job's frame arrived first
31:29    reserved         zero
=======  ===============  ===================================================

A job with CONFIG_ERROR, ABORTED or INPUT_MISSING sends no output beat and
reports 0 iterations. An ABORTED job reports no other error bit. A legal job
waiting at the head of the queue for its frame still counts in the queue
level. When the status FIFO is full the output stage waits,
so no status is ever lost.

Soft input stream
-----------------

A frame is the job's F = (nb - p) Z soft values (algorithm specification,
Soft input) in order, eight to a beat, value i of a beat in bits 8i+7:8i,
in ceil(F / 8) beats. The last beat carries TLAST and may be partly filled.
Its unused lanes are ignored. Every beat of a frame carries the job's tag
in TUSER[7:0], and the first beat has TUSER[8] (start of frame) set.

The front end pairs frames with jobs as follows.

1. No beat is compared or loaded until the job at the head of the queue has
   passed setup and is legal, and an input slot is free. A rejected job
   never touches the stream. The front end may hold one start-of-frame beat
   in a register while it waits, so TREADY can be high for that one beat.
2. While no frame is in progress, a beat without start of frame is
   discarded. Each such run of beats counts as one discarded frame when its
   TLAST is taken.
3. A beat with start of frame is compared with the head job's tag. On a
   match the frame loads into that job.
4. If the tag differs but belongs to a later pending job, the head job is
   retired with INPUT_MISSING and the beat waits for the next head job. This
   repeats until the tags match.
5. If the tag belongs to no pending job, the frame is discarded up to its
   TLAST, or up to but excluding the next beat with start of frame, counted
   in CNT_DISCARDED and flagged in FRAME_DISCARDED.

While a frame loads:

- Every lane of a beat counts as a value, since the stream has no TKEEP. If
  TLAST comes before value F - 1, the values after the TLAST beat are zero
  and the job reports INPUT_SHORT. The job is still decoded.
- If a beat with start of frame comes before value F - 1, the current frame
  ends as if TLAST had come before that beat (INPUT_SHORT), and the beat is
  treated as the start of the next frame.
- If the beat holding value F - 1 has no TLAST, the following beats are
  discarded up to and including the next TLAST, or up to but excluding the
  next beat with start of frame, and the job reports INPUT_LONG. The job is
  still decoded, and the discarded excess is not counted in CNT_DISCARDED.

Output stream
-------------

A decoded job sends its K decoded information bits b0 .. bK-1 (algorithm
specification, Stop test and decisions) on ``m_axis_dec``, 64 bits a beat,
b(64i + n) in bit n of beat i, in ceil(K / 64) beats. The last beat carries
TLAST. Its TKEEP marks the ceil((K - 64 (beats - 1)) / 8) low bytes, and
every bit of it past bK-1 is zero. Every other beat has all TKEEP bits set.
TUSER carries the tag. A job's status is posted after its last beat is
taken. Jobs are sent in push order, and a job with no output posts its
status in its turn.

Abort
-----

A write of one to CTRL.ABORT drops every job that has not finished
decoding:

- the frames in the core stop,
- the job that is loading stops, and the rest of its frame is discarded up
  to its TLAST or up to the next start of frame,
- loaded jobs waiting for the core and every queued context are removed.

Each dropped job posts ABORTED in push order. A job that setup has already
rejected keeps CONFIG_ERROR, and one already retired with INPUT_MISSING
keeps it. Jobs that have finished decoding complete normally. Contexts
pushed from the cycle after the abort write on are not affected, and the
tail of a frame dropped by an abort is not counted as discarded. An abort
keeps a start-of-frame beat that the front end holds, and the pairing rules
judge it as they would a beat still on the stream. An abort does not touch
the code table. An abort while no job is queued, loading or decoding has no
effect.

Same-cycle rules
----------------

- An abort takes effect in the cycle after its write completes. A frame
  that finishes decoding in that cycle or earlier completes normally.
- A push is checked against the queue level and the pending tags as they
  stand at the start of its cycle. A pop in the same cycle does not make
  room for it.
- A code-table write is checked against the slot's job count at the start of
  its cycle, so a status posted in the same cycle does not release the slot
  for it.
- A counter written in the same cycle as an event it counts reads one
  afterwards. An IRQ_STATUS bit set by an event in the cycle it is written
  with one stays set.
- An access to an offset that is not a multiple of 4 completes with
  PSLVERR.
- A frame with an unknown tag is counted at its first beat.

Reset
-----

The block has one clock domain and one reset, so a reset always resets
everything. ``rst_ni`` asserts asynchronously. Its release is synchronized
inside the block, and the block leaves reset on the second rising edge of
``clk_i`` after ``rst_ni`` rises. While the block is in reset:

- ``s_axis_llr_tready_o``, ``m_axis_dec_tvalid_o``, ``pready_o`` and
  ``irq_o`` are low,
- the context queue, the status FIFO, every job in flight, the counters, the
  context registers, IRQ_ENABLE, IRQ_STATUS and CODE_SEL are cleared, the
  sequence number returns to zero, and every code slot becomes EMPTY with an
  all-zero descriptor, no entries and a job count of zero.

Memory contents are never assumed. An APB access that is in progress when
reset asserts, like one that starts during reset, waits (PREADY low) and
completes in the first cycle after reset ends, on the registers as reset
leaves them. Software must not reset the block while it has an access to the
block in progress. The first input beat
offered after reset is treated by the pairing rules above, so the tail of a
frame cut by reset is discarded.

Observation points
------------------

For verification the core exposes, as plain internal signals of
``gr_ldpc_core`` (instance ``u_core`` of ``gr_ldpc_dec``), every write-back
of an a-posteriori column:

====================  ===================================================
signal                meaning
====================  ===================================================
obs_wb_valid          a column is written back this cycle
obs_wb_tag            tag of the job whose frame it belongs to
obs_wb_iteration      iteration, from 1
obs_wb_layer          layer index in table order, from 0
obs_wb_column         block column
obs_wb_value[t]       new value of bit t of the column (natural order),
                      for t < Z
====================  ===================================================

Each write-back is seen once, in the cycle ``obs_wb_valid`` is high. For one
job, the write-backs come in iteration and layer order, and within a layer
in table order.
