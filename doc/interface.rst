Interface specification
=======================

This note specifies everything that is seen at the ports and registers of
both builds. The arithmetic of decoding is in the algorithm specification.
Both builds run on one clock (``clk_i``, 64 MHz) and one active-low
asynchronous reset (``rst_ni``).

Jobs
----

Software describes a burst by a job context, pushes it into the context
queue, and sends the burst's soft values on the input stream (payload build)
or lets the DMA fetch them (gateway build). Each job then passes three
stages in push order: load, decode and output. A job's status is posted when
it leaves the output stage. Statuses are posted in push order, one per
pushed job, whatever happens to the job.

Every context carries an 8-bit tag. The tags of all pending contexts must
differ. A context is pending from its push until its burst starts to load (for
K = 0, its zero-filled load), or until it is rejected, retired or dropped.

Payload build ports
-------------------

Top module ``gr_ctc_payload``.

=======================  ===  ===================  ==========================================
port                     dir  width                meaning
=======================  ===  ===================  ==========================================
clk_i                    in   1                    clock
rst_ni                   in   1                    asynchronous reset, active low
psel_i                   in   1                    APB4 select
penable_i                in   1                    APB4 enable
pwrite_i                 in   1                    APB4 write
paddr_i                  in   12                   APB4 byte address
pwdata_i                 in   32                   APB4 write data
pstrb_i                  in   4                    APB4 write strobes
pprot_i                  in   3                    APB4 protection, ignored
prdata_o                 out  32                   APB4 read data
pready_o                 out  1                    APB4 ready
pslverr_o                out  1                    APB4 error
s_axis_tvalid_i          in   1                    soft input stream
s_axis_tready_o          out  1
s_axis_tdata_i           in   64                   eight soft values, value i in bits 8i+7:8i
s_axis_tuser_i           in   9                    bits 7:0 tag, bit 8 start of burst
s_axis_tlast_i           in   1                    last beat of a burst
m_axis_dec_tvalid_o      out  1                    decoded bits
m_axis_dec_tready_i      in   1
m_axis_dec_tdata_o       out  64                   decoded bits, first bit in bit 0
m_axis_dec_tkeep_o       out  8                    valid bytes
m_axis_dec_tuser_o       out  8                    job tag
m_axis_dec_tlast_o       out  1                    last beat of a job
m_axis_enc_tvalid_o      out  1                    re-encoded codeword
m_axis_enc_tready_i      in   1
m_axis_enc_tdata_o       out  64                   codeword bits, first bit in bit 0
m_axis_enc_tkeep_o       out  8                    valid bytes
m_axis_enc_tuser_o       out  8                    job tag
m_axis_enc_tlast_o       out  1                    last beat of a job
irq_o                    out  1                    interrupt, level, active high
=======================  ===  ===================  ==========================================

Gateway build ports
-------------------

Top module ``gr_ctc_gateway``. It has the clock, reset, APB4 and interrupt
ports of the payload build, no stream ports, and one AXI4 master with
64-bit addresses, 128-bit data and 4-bit IDs. Every burst is INCR with
16-byte beats, at most 16 beats long, and never crosses a 4 KB boundary.

=================  ===  =====  ===============================================
port               dir  width  meaning
=================  ===  =====  ===============================================
m_axi_awvalid_o    out  1      write address valid
m_axi_awready_i    in   1      write address ready
m_axi_awid_o       out  4      0 decoded bits, 1 status word
m_axi_awaddr_o     out  64     byte address, 16-byte aligned
m_axi_awlen_o      out  8      beats minus one, 0 to 15
m_axi_awsize_o     out  3      always 4 (16 bytes)
m_axi_awburst_o    out  2      always 01 (INCR)
m_axi_awlock_o     out  1      always 0
m_axi_awcache_o    out  4      always 0011
m_axi_awprot_o     out  3      always 000
m_axi_awqos_o      out  4      always 0
m_axi_awregion_o   out  4      always 0
m_axi_wvalid_o     out  1      write data valid
m_axi_wready_i     in   1      write data ready
m_axi_wdata_o      out  128    write data, byte i in bits 8i+7:8i
m_axi_wstrb_o      out  16     byte enables
m_axi_wlast_o      out  1      last beat of a burst
m_axi_bvalid_i     in   1      write response valid
m_axi_bready_o     out  1      write response ready
m_axi_bid_i        in   4      write response ID
m_axi_bresp_i      in   2      00 OKAY, 01 EXOKAY, 10 SLVERR, 11 DECERR
m_axi_arvalid_o    out  1      read address valid
m_axi_arready_i    in   1      read address ready
m_axi_arid_o       out  4      0 descriptor, 1 soft input
m_axi_araddr_o     out  64     byte address, 16-byte aligned
m_axi_arlen_o      out  8      beats minus one, 0 to 15
m_axi_arsize_o     out  3      always 4 (16 bytes)
m_axi_arburst_o    out  2      always 01 (INCR)
m_axi_arlock_o     out  1      always 0
m_axi_arcache_o    out  4      always 0011
m_axi_arprot_o     out  3      always 000
m_axi_arqos_o      out  4      always 0
m_axi_arregion_o   out  4      always 0
m_axi_rvalid_i     in   1      read data valid
m_axi_rready_o     out  1      read data ready
m_axi_rid_i        in   4      read data ID
m_axi_rdata_i      in   128    read data, byte i in bits 8i+7:8i
m_axi_rresp_i      in   2      as BRESP
m_axi_rlast_i      in   1      last beat of a burst
=================  ===  =====  ===============================================

Responses of one ID return in request order, as AXI4 requires. Responses
of the two IDs may interleave in any way, beat by beat on R. EXOKAY counts
as OKAY, and SLVERR and DECERR are handled alike.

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
0x000   ID              RO      31:16 0x4752 ("GR"), 15:8 major version (1),
                                7:0 minor version (0), value 0x47520100
0x004   BUILD           RO      4:0 W, 8 encoder present, 9 DMA present,
                                23:16 context queue depth, 31:24 status depth
0x008   CTRL            WO      0 ABORT, 1 RING_ENABLE (gateway, reads back in
                                STATE), 2 QUIESCE (gateway)
0x00C   STATE           RO      6:0 context queue level, 12:8 status FIFO
                                level, 16 loading, 17 decoding, 18 output
                                busy, 19 encoder busy, 20 ring enabled,
                                21 DMA idle
0x010   IRQ_STATUS      RW1C    0 STATUS_READY (status FIFO not empty, not
                                clearable), 1 PUSH_REFUSED, 2 BURST_DISCARDED,
                                3 DESC_ERROR
0x014   IRQ_ENABLE      RW      same bits
0x020   CTX_N           RW      12:0 N
0x024   CTX_P01         RW      11:0 P0, 27:16 P1
0x028   CTX_P23         RW      11:0 P2, 27:16 P3
0x02C   CTX_MASK        RW      puncture mask, bit 0 first position
0x030   CTX_CFG         RW      5:0 mask length, 12:8 iterations, 20:16 scale,
                                28:24 window count
0x034   CTX_MODE        RW      0 log-MAP (0 max-log-MAP), 2:1 CRC mode
                                (0 none, 1 CRC-16, 2 CRC-32), 3 early stop,
                                4 re-encode, 15:8 tag
0x038   CTX_PUSH        WO      any write pushes the context registers
0x040   STAT_POP        RO      a read pops the oldest status word
0x050   CNT_JOBS        RW      statuses posted, a write clears it
0x054   CNT_REFUSED     RW      pushes refused, a write clears it
0x058   CNT_DISCARDED   RW      input bursts discarded, a write clears it
0x05C   CNT_EARLY       RW      jobs stopped early, a write clears it
0x080   RING_BASE_LO    RW      gateway, descriptor ring address 31:6
0x084   RING_BASE_HI    RW      gateway, address 63:32
0x088   RING_SIZE       RW      gateway, entries, a power of two 2 .. 256
0x08C   RING_HEAD       RW      gateway, index of the next free entry
0x090   RING_TAIL       RO      gateway, index of the next entry to fetch
0x094   DESC_ERROR      RO      gateway, index of the last descriptor whose
                                read failed
======  ==============  ======  ===============================================

Gateway registers read as zero and ignore writes in the payload build.
Counters saturate at all ones. CNT_JOBS and CNT_EARLY count statuses as
they are posted in the status FIFO, so in the gateway build a job whose
descriptor has POST clear is not counted. IRQ_STATUS bits 1 to 3 are sticky and clear
when written with one. ``irq_o`` is registered. It is high in the cycle
after one in which a bit is set in both IRQ_STATUS and IRQ_ENABLE.

Context push
~~~~~~~~~~~~

A write to CTX_PUSH copies CTX_N to CTX_MODE into the context queue (64
entries) and gives the job the next sequence number (8 bits, from 0 after
reset). Refused pushes take no sequence number. The push is refused with
PSLVERR, counted in CNT_REFUSED and flagged in PUSH_REFUSED when the queue
is full or when the tag is already pending. The job in setup and the head
job waiting for its input are held outside the queue and are not counted in
STATE's level, so up to 66 contexts can be pending. Legality is checked
later, when the job reaches setup, and never refuses a push.

Status
~~~~~~

A read of STAT_POP returns and removes the oldest status word. When the
status FIFO (16 entries) is empty the read returns zero with PSLVERR and
removes nothing. The status word is:

=======  ===============  ===================================================
bits     field            meaning
=======  ===============  ===================================================
7:0      tag              the job's tag
15:8     seq              the job's sequence number
21:16    halves           half-iterations run (0 for a job not decoded)
22       crc_pass         the job selects a CRC and the output bits check
23       early_stop       the stop test passed before the last half
24       CONFIG_ERROR     the job broke a legality rule
25       INPUT_SHORT      the burst ended early and was zero-filled
26       INPUT_LONG       the burst ran long and the excess was discarded
27       ABORTED          the job was dropped by an abort
28       INPUT_MISSING    a later job's burst arrived first
29       READ_ERROR       gateway, an input read failed
30       WRITE_ERROR      gateway, an output or status write failed
31       reserved         zero
=======  ===============  ===================================================

A job with CONFIG_ERROR, ABORTED, INPUT_MISSING or READ_ERROR is not
decoded and produces no output beat. When the status FIFO is full, the
output stage waits, so no status is ever lost.

Soft input stream (payload)
---------------------------

A burst is the sequence of the job's K soft values (algorithm specification,
Codeword, puncturing and soft input) in order, eight to a beat, value i of
a beat in bits 8i+7:8i. The last beat carries TLAST and may be partly
filled. Its unused lanes are ignored. Every beat of a burst carries the
job's tag in TUSER[7:0], and the first beat has TUSER[8] (start of burst)
set.

The front end pairs bursts with jobs as follows.

1. No beat is compared or loaded until the job at the head has passed
   setup, is legal, expects K >= 1 values, and an input buffer is free. A
   rejected job and a job with K = 0 never touch the stream. The front end
   may hold one start-of-burst beat in a register while it waits, so
   TREADY can be high for that one beat.
2. While no burst is in progress, a beat without start of burst is
   discarded. Each such run of beats counts as one discarded burst when its
   TLAST is taken.
3. A beat with start of burst is compared with the head job's tag. On a
   match the burst loads into that job.
4. If the tag differs but belongs to a later pending job, the head job is
   retired with INPUT_MISSING (it travels on as an empty record) and the beat
   waits for the next head job. This repeats until the tags match.
5. If the tag belongs to no pending job, the burst is discarded up to its
   TLAST, or up to but excluding the next beat with start of burst, counted
   in CNT_DISCARDED and flagged in BURST_DISCARDED.

While a burst loads:

- Every lane of a beat counts as a value, since the stream has no TKEEP.
  If TLAST comes before value K-1, the values after the TLAST beat are zero
  and the job reports INPUT_SHORT. A source should therefore send zeros in
  the unused lanes of a short burst's last beat.
- If a beat with start of burst comes before value K-1, the current burst
  ends as if TLAST had come before that beat (INPUT_SHORT), and the beat is
  treated as the start of the next burst.
- If the beat holding value K-1 has no TLAST, the following beats are
  discarded up to and including the next TLAST, or up to but excluding the
  next beat with start of burst, and the job reports INPUT_LONG.

Same-cycle rules
~~~~~~~~~~~~~~~~

- A push is checked against the queue level and the pending tags as they
  stand at the start of its cycle. A pop or a release in the same cycle does
  not make room for it.
- A counter written in the same cycle as an event it counts reads one
  afterwards. An IRQ_STATUS bit set by an event in the cycle it is written
  with one stays set.
- An access to an offset that is not a multiple of 4 completes with
  PSLVERR. Reads of CTRL and CTX_PUSH return zero without an error.
- An abort takes effect in the cycle after its write completes.
- A burst with an unknown tag is counted at its first beat. The tail of a
  burst dropped by an abort is discarded without being counted.
- A job with K = 0 is decoded from all-zero input.
- A STAT_POP read sees the status FIFO as it stands at the start of its
  cycle, so a status posted in that cycle is left for the next read.

Output streams (payload)
------------------------

A decoded job sends its 2N decoded bits b0 .. b2N-1 (algorithm
specification, CRC) on ``m_axis_dec``, 64 bits a beat, b(64i + n) in bit n of
beat i, in ceil(2N / 64) beats. The last beat carries TLAST and its TKEEP
marks the 2N/8 - 8 (beats - 1) low bytes. Every other beat has all TKEEP
bits set. TUSER carries the tag. A job's status is posted after its last
decoded beat is taken. Jobs are sent in push order and a job with no output
posts its status in its turn.

A decoded job with re-encoding set also sends its codeword on
``m_axis_enc``: the K sent bits of the mother codeword of its decoded bits
(the encoder computes the circulation states and the interleaver from the
job's own context), in transmission order, packed the same way, the unused
bits of a partly filled last byte zero. A job with K = 0 sends nothing on
``m_axis_enc``. Each output stream keeps push order. The encoder keeps a
copy of two jobs' decoded bits, so backpressure on ``m_axis_enc`` stalls
``m_axis_dec`` only once both copies are full.

Abort
-----

A write of one to CTRL.ABORT drops every job that has not finished decoding:

- the job in decode stops at once,
- the job that is loading stops, and the rest of its burst is discarded up
  to its TLAST or up to the next start of burst,
- every queued context is removed.

Each dropped job posts ABORTED in push order, at the status FIFO's pace. A
job that setup has already rejected, or that has already been retired with
INPUT_MISSING or ended by a read error, keeps CONFIG_ERROR, INPUT_MISSING or
READ_ERROR instead. A dropped job keeps the INPUT_SHORT or INPUT_LONG bit of
its load. Jobs that have finished decoding complete normally, re-encoding
included. Contexts pushed from the cycle after the abort write on are not
affected. An abort keeps a start-of-burst beat that the front end holds, and
the pairing rules judge it as they would a beat still on the stream. An
abort while no job is queued, loading or decoding has no effect.

Gateway DMA
-----------

In the gateway build the DMA is the only source of jobs. A write to
CTX_PUSH is refused with PSLVERR (counted in CNT_REFUSED, flagged in
PUSH_REFUSED), and the context registers are kept but unused.

Descriptor ring
~~~~~~~~~~~~~~~

The ring is an array of RING_SIZE descriptors of 64 bytes at RING_BASE,
entry i at RING_BASE + 64 i. Software fills entries and then writes
RING_HEAD, the index of the next entry it will fill. RING_TAIL is the index
of the next entry the DMA fetches. The ring is empty when the two are equal,
so software keeps at most RING_SIZE - 1 entries filled. Both indices count
modulo RING_SIZE, and a RING_HEAD write keeps only the bits below
log2(RING_SIZE).

- A write to RING_SIZE that is not a power of two from 2 to 256 is refused
  with PSLVERR. A write to RING_SIZE, RING_BASE_LO or RING_BASE_HI while
  RING_ENABLE is set is refused with PSLVERR. An accepted RING_SIZE write
  also sets RING_HEAD and RING_TAIL to zero.
- After reset RING_SIZE is zero. Until a legal size is written no
  descriptor is fetched and RING_HEAD keeps all eight bits.
- Every write to CTRL sets RING_ENABLE to bit 1 of the written value. A
  descriptor read error clears it.
- While RING_ENABLE is set, QUIESCE is clear, the ring is not empty and a
  job slot is free, the DMA reads entry RING_TAIL as one burst of four beats
  (ARID 0). It has at most one descriptor read outstanding.
- When all four beats return with OKAY, the DMA pushes the job into the
  context queue (waiting while the queue is full) and advances RING_TAIL.
- When any beat returns an error, no field of the descriptor is used,
  RING_TAIL stays, DESC_ERROR takes the entry's index, IRQ_STATUS.DESC_ERROR
  is set and RING_ENABLE is cleared. Setting RING_ENABLE again retries the
  same entry.
- A RING_SIZE write while a descriptor read is in flight (possible once
  RING_ENABLE is clear) drops that descriptor. Its read completes on the
  bus, but no job is pushed, so it takes no slot and no sequence number, no
  error is reported and RING_TAIL is zero.

The DMA keeps up to eight jobs in flight, from the descriptor read to the
status write. Each job takes a slot 0 to 7 in turn, and the slot number is
the job's tag. Sequence numbers count from zero after reset, as for pushes
in the payload build. A slot is freed when its job's status is written and,
if the job posts, in the status FIFO.

A descriptor is 64 bytes, little-endian:

======  ===================================================================
offset  content
======  ===================================================================
0x00    CTX_N
0x04    CTX_P01
0x08    CTX_P23
0x0C    CTX_MASK
0x10    CTX_CFG
0x14    CTX_MODE (the tag and re-encode fields are ignored)
0x18    input address, 64 bits, bits 3:0 ignored
0x20    input length in bytes, bits 15:0 (bits 63:16 ignored)
0x28    output address, 64 bits, bits 3:0 ignored
0x30    status address, 64 bits, bits 3:0 ignored
0x38    bit 0 POST (the status is also posted in the status FIFO), other
        bits ignored
======  ===================================================================

Soft input
~~~~~~~~~~

The DMA reads a job's input only when the job is at the head of the front
end, has passed setup, is legal, expects K >= 1 values and an input buffer
is free (pairing rule 1 of the soft input stream). A rejected job and a job
with K = 0 are never read, so their descriptors' input fields are unused.

The DMA reads min(length, K) bytes from the input address, 16 values a beat
with value i of a beat in byte i, in INCR bursts of up to 16 beats that
never cross a 4 KB boundary, with up to four bursts outstanding (ARID 1).
Bytes past the amount read are not used. The values reach the front end as
a burst with the job's tag, so the framing rules of the soft input stream
apply:

- A length short of K is zero-filled and reported as INPUT_SHORT. A zero
  length reads nothing and loads K zeros (INPUT_SHORT).
- A length over K reads K values and reports INPUT_LONG. The excess is
  never read.

An error response on an input read beat ends the job's input at that beat.
The DMA issues no further read for the job and drops the remaining beats
of its reads in flight. The job is not decoded, produces no output and
reports READ_ERROR, with INPUT_SHORT and INPUT_LONG clear. The next job's
input is read as usual.

Decoded bits and status
~~~~~~~~~~~~~~~~~~~~~~~

A decoded job's 2N bits go to the output address in the byte order of the
payload build's output stream, 16 bytes a beat, in ceil(N / 64) beats. Every
byte that holds decoded bits is written, and the last beat's WSTRB marks
only those (N / 4 bytes in all). The writes are INCR bursts of up to 16
beats that never cross a 4 KB boundary (AWID 0). A burst's address is issued
only when all its data is held in the DMA, so a write burst never waits for
decoding.

Every job, decoded or not, writes its status word to its status address as
one 16-byte beat (AWID 1) with the word in bytes 3:0, the other bytes zero
and every WSTRB bit set. The status write is issued after every output write
of the job has been answered, so a status found in memory means the output
is in memory. Its WRITE_ERROR bit is set when an output write of the job
failed. When the descriptor has POST set, the status is then also posted in
the status FIFO, with WRITE_ERROR set as well when the status write itself
failed. A job waits in the DMA while the status FIFO is full, and its slot
stays taken. Statuses are written and posted in push order.

Abort
~~~~~

An abort drops jobs as in the payload build. The DMA issues no further input
read for the job that is loading and drops the remaining beats of its reads
in flight. Slots of dropped jobs stay taken until their ABORTED status is
written. Descriptor fetches go on while RING_ENABLE is set. A job is pushed
in the cycle after its descriptor's last read beat. One whose push falls in
the abort cycle is pushed in the next cycle, so the abort does not drop it.

Quiesce
~~~~~~~

Writing one to CTRL.QUIESCE sets QUIESCE until reset. From the next cycle
the DMA issues no new read or write address. Every transaction whose address
was issued, or is waiting for its handshake, completes: its address is
handed over, its W beats are sent and its R beats and B response are taken.
STATE.DMA_IDLE reads one when no address is waiting, no W beat is owed and
no R beat or B response is expected. Only then may software reset the
block without leaving the interconnect owed beats. The reset of the gateway
build must also reset the AXI port of the interconnect it is attached to.

In reset every AXI valid output and RREADY and BREADY are low.

Reset
-----

The block has one clock domain and one reset, so a reset always resets
everything. ``rst_ni`` asserts asynchronously. Its release is synchronized
inside the block, and the block leaves reset on the second rising edge of
``clk_i`` after ``rst_ni`` rises. While the block is in reset:

- ``s_axis_tready_o``, ``m_axis_dec_tvalid_o``, ``m_axis_enc_tvalid_o``,
  every AXI valid and ready output, ``pready_o`` and ``irq_o`` are low,
- the context queue, the status FIFO, every job in flight, the counters, the
  context registers, IRQ_ENABLE and IRQ_STATUS are cleared, and the
  sequence number returns to zero.

Memory contents are never assumed. An APB access that is in progress when
reset asserts, like one that starts during reset, waits (PREADY low) and
completes in the first cycle after reset ends, on the registers as reset
leaves them. Software must not reset the block while it has an access to the
block in progress. The first input beat
offered after reset is treated by the pairing rules above, so the tail of a
burst cut by reset (no start of burst) is discarded.

Observation points
------------------

For verification the decoder core exposes, as plain internal signals of
``gr_ctc_core`` (instance ``u_engine.u_core`` of either top):

==================  ===================================================
signal              meaning
==================  ===================================================
obs_half            index h of the half in progress
obs_wr_valid[w]     window w writes an exchange word this cycle
obs_wr_bank[w]      bank of that write (couple index = bank L + offset)
obs_wr_offset[w]    offset of that write
obs_wr_word[w]      the 32-bit exchange word written
==================  ===================================================

A write is counted once, in the cycle ``obs_wr_valid`` is high.
